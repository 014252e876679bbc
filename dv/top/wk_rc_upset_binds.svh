// upset sites in every ram and tmr register
bind wk_ram_1rw wk_ram_1rw_upset #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_upset ();

bind wk_ram_1rw wk_ram_upset_site #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_upset_site (.clk(clk));

bind wk_tmr_reg wk_tmr_upset_site #(.WIDTH(WIDTH)) u_upset_site (.clk(clk));
