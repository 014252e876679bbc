// upset sites in every ram and tmr register
bind wk_ram_1rw wk_ram_1rw_upset #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_upset ();

bind wk_ram_1rw wk_ram_upset_site #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_upset_site (.clk(clk));

bind wk_tmr_reg wk_tmr_upset_site #(.WIDTH(WIDTH)) u_upset_site (.clk(clk));

// scrub visits of every secded ram, from its scrub port
bind wk_ecc_ram wk_scrub_visit_mon #(
    .WORDS (WORDS),
    .ADDR_W(ADDR_W)
) u_scrub_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .req       (req),
    .we        (we),
    .addr      (addr),
    .scrub_ack (scrub_ack),
    .scrub_addr(scrub_addr),
    .scrub_sbe (scrub_sbe),
    .scrub_dbe (scrub_dbe)
);
