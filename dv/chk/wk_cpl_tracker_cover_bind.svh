bind wk_cpl_tracker wk_cpl_tracker_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(tag.lookup_valid),
    .lookup_ready(tag.lookup_ready),
    .lookup_tag  (tag.lookup_tag),
    .end_valid   (tag.end_valid),
    .end_ready   (tag.end_ready),
    .end_tag     (tag.end_tag),
    .end_timeout (tag.end_timeout)
);
