module wk_peer_table_chk #(
    parameter  int ENTRIES = 32,
    parameter  int LANES   = 2,
    localparam int INDEX_W = $clog2(ENTRIES),
    localparam int COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               enter_valid,
    input logic               overflow,
    input logic [COUNT_W-1:0] free,

    input logic [  LANES-1:0]              enter_go,
    input logic [  LANES-1:0][INDEX_W-1:0] slot,
    input logic [ENTRIES-1:0]              valid,
    input logic [COUNT_W-1:0]              used,
    input logic [COUNT_W-1:0]              reserved,
    input logic                            rsv_valid,
    input logic [COUNT_W-1:0]              rsv_count,
    input logic                            ret_valid,
    input logic [COUNT_W-1:0]              ret_count,
    input logic                            rsv_clear,

    input logic answer,
    input logic answer_done,
    input logic cpl_valid,
    input logic cpl_ready,

    input logic [ENTRIES-1:0] orphan,
    input logic [ENTRIES-1:0] pending,
    input logic [ENTRIES-1:0] stale,
    input logic [INDEX_W-1:0] answer_index,
    input logic               answer_dropped
);

  // Reservations not yet matched by an arrival, and arrivals whose
  // reservation has not returned. A clear drops reservations whose requests
  // may still arrive, so the ledger is checked only until the first clear.
  logic [COUNT_W-1:0] entering;
  logic [COUNT_W-1:0] live;
  logic [COUNT_W-1:0] awaited_q;
  logic [COUNT_W-1:0] arrived_q;
  logic               cleared_q;

  always_comb begin
    entering = '0;
    for (int lane = 0; lane < LANES; lane++) entering += COUNT_W'(enter_go[lane]);
    live = '0;
    for (int index = 0; index < ENTRIES; index++) live += COUNT_W'(valid[index]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaited_q <= '0;
      arrived_q <= '0;
      cleared_q <= 1'b0;
    end else begin
      awaited_q <= awaited_q + (rsv_valid ? rsv_count : '0) - entering;
      arrived_q <= arrived_q + entering - (ret_valid ? ret_count : '0);
      if (rsv_clear) cleared_q <= 1'b1;
    end
  end

  // every entry is counted once while it is held and freed once
  a_used :
  assert property (@(posedge clk) disable iff (!rst_n) used == live)
  else $error("wk_peer_table: %0d entries counted, %0d held", used, live);

  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || cleared_q)
      reserved == awaited_q + arrived_q)
  else $error("wk_peer_table: reservation count %0d, ledger %0d", reserved, awaited_q + arrived_q);

  a_free_safe :
  assert property (@(posedge clk) disable iff (!rst_n || cleared_q)
      {1'b0, free} + live + awaited_q <= (COUNT_W + 1)'(ENTRIES))
  else $error("wk_peer_table: free count offers an entry that is held or reserved");

  // an arriving request never takes an entry that is held, nor the entry of the other lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) enter_go[lane] |-> !valid[slot[lane]])
    else $error("wk_peer_table: lane %0d wrote over a held entry", lane);
  end

  if (LANES == 2) begin : g_two_lanes
    a_slots_differ :
    assert property (@(posedge clk) disable iff (!rst_n) &enter_go |-> slot[0] != slot[1])
    else $error("wk_peer_table: both lanes wrote one entry");
  end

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

  // an entry of a requester whose port has reset since gets no completion, and keeps its mark
  a_orphan_silent :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !orphan[answer_index])
  else $error("wk_peer_table: completion offered for orphaned entry %0d", answer_index);

  a_dropped_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_dropped |-> answer && !cpl_valid && valid[answer_index] && orphan[answer_index])
  else $error("wk_peer_table: entry %0d dropped outside the answers", answer_index);

  a_orphan_held :
  assert property (@(posedge clk) disable iff (!rst_n) (orphan & ~valid) == '0)
  else $error("wk_peer_table: orphan mark on a free entry");

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~valid) == '0)
  else $error("wk_peer_table: queued-completion mark on a free entry");

  for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
    a_orphan_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[index] && (orphan[index] || stale[index]) |=> orphan[index] || !valid[index])
    else $error("wk_peer_table: entry %0d of a reset requester lost its mark", index);
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ready;
  assign unused_ready = cpl_ready;
  // verilator lint_on UNUSEDSIGNAL

endmodule
