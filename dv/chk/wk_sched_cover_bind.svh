bind wk_sched wk_sched_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .grant_valid(grant_valid),
    .grant_out  (grant_out)
);
