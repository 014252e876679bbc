bind wk_scrub wk_scrub_chk #(
    .NUM_RAMS(NUM_RAMS)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .scrub_enable(blk.scrub_enable),
    .req         (req_q),
    .ack         (ack)
);
