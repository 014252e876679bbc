bind wk_peer_table wk_peer_table_chk #(
    .ENTRIES(ENTRIES),
    .LANES  (LANES)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enter_valid   (|enter_valid),
    .overflow      (overflow),
    .free          (free),
    .enter_go      (enter_go),
    .slot          (slot),
    .valid         (valid_q),
    .used          (used_q),
    .reserved      (reserved_q),
    .rsv_valid     (rsv_valid),
    .rsv_count     (rsv_count),
    .ret_valid     (ret_valid),
    .ret_count     (ret_count),
    .rsv_clear     (rsv_clear),
    .answer        (answer),
    .answer_done   (answer_done),
    .cpl_valid     (cpl_out.valid),
    .cpl_ready     (cpl_out.ready),
    .orphan        (orphan_q),
    .pending       (pending_q),
    .stale         (stale),
    .answer_index  (answer_index_q),
    .answer_dropped(answer_dropped)
);
