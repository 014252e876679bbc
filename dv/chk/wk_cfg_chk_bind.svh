bind wk_cfg wk_cfg_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (mmio.req),
    .ready    (mmio.ready),
    .rsp_valid(mmio.rsp_valid),
    .rsp_err  (mmio.rsp_err),
    .msi_valid(msi.valid),
    .msi_ready(msi.ready),
    .msi_data (msi.data),
    .msi_sop  (msi.sop),
    .msi_eop  (msi.eop),
    .msi_req  (contain.msi_req),
    .msi_done (contain.msi_done),
    .irq      (irq)
);
