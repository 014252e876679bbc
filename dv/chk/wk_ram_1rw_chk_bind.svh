bind wk_ram_1rw wk_ram_1rw_chk #(
    .WORDS(WORDS),
    .WIDTH(WIDTH),
    .HOLD_RDATA(HOLD_RDATA)
) u_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .rdata(rdata)
);
