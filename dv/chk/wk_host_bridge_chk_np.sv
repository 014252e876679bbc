module wk_host_bridge_chk_np
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                            np_push,
    input logic                                            np_in_ready,
    input logic                                            np_load,
    input logic                                            np_pop,
    input logic                                            np_valid,
    input logic [              23:0]                       np_used_q,
    input logic [     NUM_PORTS-1:0][$clog2(24 + 1) - 1:0] np_len_q,
    input logic [$clog2(24 + 1)-1:0]                       np_count_q
);

  int listed;

  always_comb begin
    listed = 0;
    for (int port = 0; port < NUM_PORTS; port++) listed += int'(np_len_q[port]);
  end

  // every entry in use is on exactly one list, and the count adds the read being sent
  a_lists_cover_pool :
  assert property (@(posedge clk) disable iff (!rst_n) listed == $countones(np_used_q))
  else $error("wk_host_mgr: read lists and pool entries disagree");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(np_count_q) == $countones(
      np_used_q
  ) + int'(np_valid))
  else $error("wk_host_mgr: read count is not the pool plus the read being sent");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) np_push |-> np_in_ready)
  else $error("wk_host_mgr: read taken with the pool full");

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) np_load |-> !np_valid && !np_pop)
  else $error("wk_host_mgr: read loaded over the one being sent");

  // reads waiting at the cycle given by +host_state=CYCLE
  longint unsigned state_cycle;
  longint unsigned cycles = 0;

  initial if (!$value$plusargs("host_state=%d", state_cycle)) state_cycle = 0;

  always @(posedge clk) begin
    cycles++;
    if (state_cycle != 0 && cycles == state_cycle) begin
      $display("host bridge read pool: %0d waiting, %0d being sent", $countones(np_used_q),
               np_valid);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (np_len_q[port] != '0) $display("  input %0d: %0d reads", port, np_len_q[port]);
      end
    end
  end

endmodule
