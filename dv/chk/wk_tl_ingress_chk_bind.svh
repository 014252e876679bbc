bind wk_tl_ingress wk_tl_ingress_chk #(
    .PORT(PORT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_valid(rx.valid),
    .rx_sop(rx.sop),
    .rx_eop(rx.eop),
    .rx_nbytes(rx.nbytes),
    .out_valid(tlp_out.valid),
    .out_sop(tlp_out.sop),
    .out_eop(tlp_out.eop),
    .out_nbytes(tlp_out.nbytes),
    .out_good(tlp_out.good),
    .out_meta(tlp_out.meta),
    .port_off(port_off),
    .events(err.event_pulse),
    .hdr_valid(err.hdr_valid),
    .init_done(fc.init_done),
    .adv_update(fc.adv_update),
    .room_hdr(u_credit.room_hdr_q),
    .room_data(u_credit.room_data_q)
);
