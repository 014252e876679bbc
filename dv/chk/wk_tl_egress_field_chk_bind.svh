bind wk_tl_egress_field wk_tl_egress_field_chk #(
    .WIDTH(WIDTH)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_down     (link_down),
    .clear         (clear),
    .infinite      (infinite),
    .limit         (limit_q),
    .consumed      (consumed_q),
    .reserved      (reserved_q),
    .avail         (avail_q),
    .increase_valid(increase_valid_q),
    .increase      (increase_q)
);
