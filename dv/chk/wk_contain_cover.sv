module wk_contain_cover
  import wk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [NUM_ROOT_PORTS-1:0] contained,
    input logic                      flush_valid,
    input logic                      reasm_valid,
    input logic                      tags_valid,
    input logic                      answer_valid,
    input logic                      msi_req,
    input logic [NUM_ROOT_PORTS-1:0] link_up
);

  // each containment step entered
  c_step_flush :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(flush_valid));

  c_step_reasm :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(reasm_valid));

  c_step_tags :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tags_valid));

  c_step_answer :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(answer_valid));

  c_step_msi :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(msi_req));

  // two ports at once, and a contained port whose link is down
  c_two_ports :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(contained) >= 2);

  c_link_down :
  cover property (@(posedge clk) disable iff (!rst_n) (contained & ~link_up) != '0);

endmodule
