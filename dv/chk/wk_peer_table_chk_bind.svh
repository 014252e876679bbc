bind wk_peer_table wk_peer_table_chk #(
    .ENTRIES(ENTRIES)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .enter_valid(|enter_valid),
    .overflow   (overflow),
    .free       (free),
    .answer     (answer),
    .answer_done(answer_done),
    .cpl_valid  (cpl_out.valid),
    .cpl_ready  (cpl_out.ready)
);
