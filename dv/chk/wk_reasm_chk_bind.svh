bind wk_reasm wk_reasm_chk #(
    .OUTPUT(OUTPUT)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase_q),
    .cell_valid    (cell_in.cell_valid[0]),
    .cell_src      (cell_in.src_port),
    .second_kill   (cell_in.kill[1]),
    .sel_valid     (xcfg.sel_valid[OUTPUT]),
    .sel_src       (xcfg.sel_src[OUTPUT]),
    .rsv_valid     (credit.rsv_valid),
    .available     (available_q),
    .free_count    (free_count),
    .out_valid     (tlp_out.valid),
    .out_ready     (tlp_out.ready),
    .out_data      (tlp_out.data),
    .out_sop       (tlp_out.sop),
    .out_eop       (tlp_out.eop),
    .out_nbytes    (tlp_out.nbytes),
    .out_nullify   (tlp_out.nullify),
    .reasm_valid   (contain.reasm_valid),
    .reasm_done    (contain.reasm_done[OUTPUT]),
    .protocol_error(protocol_error),
    .list_collision(list_collision),
    .overflow      (overflow)
);
