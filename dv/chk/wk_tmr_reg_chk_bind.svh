bind wk_tmr_reg wk_tmr_reg_chk #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (we),
    .d       (d),
    .q       (q),
    .disagree(disagree),
    .copy_a  (copy_a),
    .copy_b  (copy_b),
    .copy_c  (copy_c)
);
