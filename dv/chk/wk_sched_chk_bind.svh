bind wk_sched wk_sched_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (phase),
    .weight      (weight),
    .random_match(random_match),
    .merged_match(merged_match),
    .used_nonzero(used_nonzero),
    .slot_match  (slot_match),
    .grant_match (grant_match),
    .grant_valid (grant_valid),
    .grant_out   (grant_out),
    .sel_valid   (sel_valid),
    .sel_src     (sel_src),
    .rsv_valid   (rsv_valid),
    .rsv_src     (rsv_src)
);
