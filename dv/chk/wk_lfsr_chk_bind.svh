bind wk_lfsr wk_lfsr_chk #(
    .WIDTH(WIDTH),
    .SEED (SEED)
) u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .state(state)
);
