bind wk_contain wk_contain_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .contained   (contain.contained),
    .flush_valid (contain.flush_valid),
    .reasm_valid (contain.reasm_valid),
    .tags_valid  (contain.tags_valid),
    .answer_valid(contain.answer_valid),
    .msi_req     (stat.msi_req),
    .link_up     (link_up)
);
