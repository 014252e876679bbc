module wk_tmr_upset_site
  import wk_tb_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input logic clk
);

  int site;

  initial site = add_upset_site($sformatf("%m"), SITE_TMR, 1, WIDTH);

  // one copy of the register, as an upset would hit it
  always @(upset_kick) begin
    if (upset_target == site) begin
      @(negedge clk);
      case (upset_copy)
        0: wk_tmr_reg.copy_a[upset_bit] = ~wk_tmr_reg.copy_a[upset_bit];
        1: wk_tmr_reg.copy_b[upset_bit] = ~wk_tmr_reg.copy_b[upset_bit];
        default: wk_tmr_reg.copy_c[upset_bit] = ~wk_tmr_reg.copy_c[upset_bit];
      endcase
      upset_hits++;
    end
  end

endmodule
