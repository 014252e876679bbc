bind wk_ecc_ram wk_ecc_ram_chk #(
    .WORDS(WORDS),
    .LANES(LANES)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .we         (we),
    .addr       (addr),
    .rvalid     (rvalid),
    .rd_sbe     (rd_sbe),
    .rd_dbe     (rd_dbe),
    .init_done  (init_done),
    .scrub_req  (scrub_req),
    .scrub_ack  (scrub_ack),
    .scrub_addr (scrub_addr),
    .scrub_sbe  (scrub_sbe),
    .scrub_dbe  (scrub_dbe),
    .scrub_read (scrub_read),
    .scrub_write(scrub_write),
    .scrub_done (scrub_done),
    .lane_dbe   (lane_dbe),
    .ram_addr   (ram_addr)
);
