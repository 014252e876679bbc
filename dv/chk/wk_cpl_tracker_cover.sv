module wk_cpl_tracker_cover
  import wk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             lookup_valid,
    input logic             lookup_ready,
    input logic [TAG_W-1:0] lookup_tag,
    input logic             end_valid,
    input logic             end_ready,
    input logic [TAG_W-1:0] end_tag,
    input logic             end_timeout
);

  logic lookup;
  logic timeout;
  assign lookup  = lookup_valid && lookup_ready;
  assign timeout = end_valid && end_ready && end_timeout;

  // a completion and a timeout in the same cycle
  c_cpl_with_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && timeout);

  c_cpl_with_own_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && timeout && lookup_tag == end_tag);

endmodule
