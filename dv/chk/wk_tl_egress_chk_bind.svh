bind wk_tl_egress wk_tl_egress_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_ready   (tlp_in.ready),
    .out_valid  (tlp_out.valid),
    .out_ready  (tlp_out.ready),
    .out_data   (tlp_out.data),
    .out_sop    (tlp_out.sop),
    .out_eop    (tlp_out.eop),
    .out_nbytes (tlp_out.nbytes),
    .out_nullify(tlp_out.nullify),
    .mps        (cfg.mps),
    .claim_valid(credit.claim_valid),
    .claim_src  (credit.claim_src),
    .overflow   (rsv_overflow),
    .underflow  (rsv_underflow)
);
