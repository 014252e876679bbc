module wk_peer_table_chk #(
    parameter  int ENTRIES = 32,
    localparam int COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               enter_valid,
    input logic               overflow,
    input logic [COUNT_W-1:0] free,

    input logic answer,
    input logic answer_done,
    input logic cpl_valid,
    input logic cpl_ready
);

  // the reservation at revalidation keeps a free entry for every request that arrives
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else $error("wk_peer_table: request arrived with every entry in use");

  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) free <= COUNT_W'(ENTRIES))
  else $error("wk_peer_table: %0d free entries", free);

  // answers are offered only while containment asks for them
  a_answer_only :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> answer)
  else $error("wk_peer_table: completion offered without answer");

  a_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) answer_done |-> answer && !cpl_valid)
  else $error("wk_peer_table: answer_done with answers still offered");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_done && answer && !enter_valid |=> answer_done || !answer)
  else $error("wk_peer_table: answer_done dropped while answer held");

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ready;
  assign unused_ready = cpl_ready;
  // verilator lint_on UNUSEDSIGNAL

endmodule
