module wk_voq_chk
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT   = 0,
    parameter int UNITS_W = VOQ_CELL_W + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [   PHASE_W-1:0]               phase,
    input logic [ NUM_PORTS-1:0][WEIGHT_W-1:0] weight,
    input logic                                in_accept,
    input logic                                in_ready,
    input logic                                in_sop,
    input logic                                in_eop,
    input logic                                cell_valid,
    input logic                                beat_valid,
    input logic                                beat_sop,
    input logic                                beat_eop,
    input logic                                second_cell,
    input logic                                second_sop,
    input logic                                second_eop,
    input logic [    BEAT_W-1:0]               second_data,
    input logic                                reinit,
    input logic                                pool_pop,
    input logic                                pool_ok,
    input logic [VOQ_CELL_W-1:0]               pool_cell,
    input logic                                pool_push,
    input logic [VOQ_CELL_W-1:0]               pool_push_cell,
    input logic [  VOQ_CELL_W:0]               free_cells,
    input logic                                free_dbe,
    input logic                                alloc_fail,
    input logic                                large_alloc,
    input logic                                unit_take,
    input logic                                link_pending,
    input logic                                link_new,
    input logic                                link_ack,
    input logic [           1:0]               fifo_in_valid,
    input logic [           1:0]               fifo_in_ready,
    input logic                                grant,
    input logic                                flush_take,
    input logic [    NUM_SQ-1:0][ UNITS_W-1:0] unit_count,
    input logic [ NUM_PORTS-1:0][WEIGHT_W-1:0] cells,
    input logic [ NUM_PORTS-1:0]               flushing,
    input logic                                commit_valid,
    input logic                                desc_write,
    input logic                                credit_valid,
    input logic                                pack_full,
    input logic                                sealed_commit,
    input logic                                flush_move,
    input logic                                flush_discard,

    input wk_head_t [   NUM_SQ-1:0]             ord_head,
    input logic                                 posted_in,
    input logic     [   PORT_W-1:0]             posted_in_voq,
    input logic                                 posted_out,
    input logic     [   PORT_W-1:0]             posted_out_voq,
    input logic     [          1:0][TLPS_W-1:0] posted_out_tlps,
    input logic                                 ord_clear,
    input logic     [   PORT_W-1:0]             ord_clear_voq,
    input wk_need_t [NUM_PORTS-1:0]             need
);

  // cells handed out and not yet returned
  logic [ VOQ_CELLS-1:0] held_q;
  logic [VOQ_CELL_W+1:0] cell_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      held_q <= '0;
    end else begin
      if (pool_pop && pool_ok) held_q[pool_cell] <= 1'b1;
      if (pool_push) held_q[pool_push_cell] <= 1'b0;
    end
  end

  // cells of uncorrectable free-list words, which are never handed out again
  logic [VOQ_CELL_W:0] lost_q;
  logic [VOQ_CELL_W:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) lost_q <= '0;
    else if (free_dbe) lost_q <= lost_q + (VOQ_CELL_W + 1)'(FREE_WORD_CELLS);
  end

  assign held_count = (VOQ_CELL_W + 1)'($countones(held_q));

  always_comb begin
    cell_sum = '0;
    for (int j = 0; j < NUM_PORTS; j++) cell_sum += (VOQ_CELL_W + 2)'(cells[j]);
  end

  // free list
  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || reinit)
      pool_pop && pool_ok |-> !held_q[pool_cell])
  else $error("cell %0d handed out twice", pool_cell);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n || reinit)
      pool_push |-> held_q[pool_push_cell] && !(pool_pop && pool_ok && pool_cell == pool_push_cell))
  else $error("cell %0d returned while free", pool_push_cell);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || reinit)
      free_cells + held_count + lost_q == (VOQ_CELL_W + 1)'(VOQ_CELLS))
  else $error("free count %0d with %0d cells held and %0d lost", free_cells, held_count, lost_q);

  a_store_never_short :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_fail)
  else $error("no free cell for a tlp within the advertised credits");

  a_one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) !(large_alloc && unit_take));

  // queue counts
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_sq
    a_units_bound :
    assert property (@(posedge clk) disable iff (!rst_n) unit_count[s] <= UNITS_W'(VOQ_CELLS));
  end

  a_cells_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cell_sum <= (VOQ_CELL_W + 2)'(VOQ_CELLS))
  else $error("%0d cells queued", cell_sum);

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_voq
    a_weight_is_cells :
    assert property (@(posedge clk) disable iff (!rst_n) weight[j] == '0 || weight[j] == cells[j]);

    a_no_weight_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flushing[j] && phase == 2'd3 |-> weight[j] == '0);
  end

  // ingress handshake, closed while the store is in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  // The data link layer can start a tlp in the cycle after a one-beat tlp when the
  // partner sends back to back, and a root-port input takes it into its skid queue,
  // so only the host input is held to a gap between tlp starts.
  if (INPUT == HOST_PORT) begin : g_host
    a_tlp_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) in_accept && in_sop |=> !(in_accept && in_sop))
    else $error("two tlps started in consecutive cycles");

    a_host_rate :
    assert property (@(posedge clk) disable iff (!rst_n) in_accept && in_sop && in_eop |=> !in_accept);
  end

  // bank write queues and links
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid[b] |-> fifo_in_ready[b])
    else $error("bank %0d write queue overflow", b);
  end

  a_link_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) link_new |-> !link_pending || link_ack)
  else $error("link write overtaken");

  // cells on the crossbar: four beats from phase 0 to phase 3
  a_cell_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid != $past(
      cell_valid
  ) |-> phase == 2'd0);

  a_beat_in_cell :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_valid || beat_sop || beat_eop) |-> cell_valid);

  // Lane 1 carries the next cell of the tlp on lane 0, or the first cell of
  // the unit behind it, which then starts on beat 0 and follows a lane 0 cell
  // whose last start or end beat closed its tlp. A lane 0 cell with neither
  // is the middle of a long tlp.
  logic first_seen_q;
  logic first_open_q;
  logic first_seen;
  logic first_open;
  logic second_starts_q;

  always_comb begin
    first_seen = (phase == 2'd0) ? 1'b0 : first_seen_q;
    first_open = (phase == 2'd0) ? 1'b0 : first_open_q;
    if (beat_valid && (beat_sop || beat_eop)) begin
      first_seen = 1'b1;
      first_open = !beat_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen_q    <= 1'b0;
      first_open_q    <= 1'b0;
      second_starts_q <= 1'b0;
    end else begin
      first_seen_q <= first_seen;
      first_open_q <= first_open;
      if (phase == 2'd0) second_starts_q <= second_cell && second_sop;
    end
  end

  a_second_start_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_sop && phase != 2'd0 |-> second_starts_q)
  else $error("lane 1 starts a tlp inside a cell it did not start");

  a_second_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid && phase == 2'd3 && second_starts_q |-> first_seen && !first_open)
  else $error("lane 1 starts a tlp while lane 0 is inside one");

  if (INPUT == HOST_PORT) begin : g_host_lane
    logic [4:0] kind;
    logic [2:0] format;

    assign kind   = tlp_type(second_data);
    assign format = tlp_fmt(second_data);

    a_second_no_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        second_sop |-> kind[4:3] == TYPE_MSG_HI || kind == TYPE_CPL || kind == TYPE_CPL_LOCKED ||
        ((format == FMT_3DW_DATA || format == FMT_4DW_DATA) && kind == TYPE_MEM))
    else $error("host request starts on lane 1");
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant && flush_take));

  a_grant_phase :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> phase == 2'd0);

  // cover points of the test plan
  c_cell_packed_full :
  cover property (@(posedge clk) disable iff (!rst_n) pack_full);

  c_sealed_by_grant :
  cover property (@(posedge clk) disable iff (!rst_n) sealed_commit);

  c_flush_converts :
  cover property (@(posedge clk) disable iff (!rst_n) flush_move);

  c_flush_discards :
  cover property (@(posedge clk) disable iff (!rst_n) flush_discard);

  // unused here, kept for the trace
  logic unused_ok;
  assign unused_ok = ^{desc_write, credit_valid};

  // Ordering, with posted counts kept here. A non-posted or completion head
  // chosen in phase 2 had no posted tlp of its voq ahead of it in phase 1,
  // unless it was relaxed. The posted tlps ahead of a head are its stamp less
  // those that have left, when that is within the queue.
  logic [NUM_PORTS-1:0][STAMP_W-1:0] entered_q;
  logic [NUM_PORTS-1:0][STAMP_W-1:0] left_q;
  logic [NUM_PORTS-1:0][        3:0] cleared_q;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      entered_q <= '0;
      left_q    <= '0;
      cleared_q <= '1;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        cleared_q[j] <= {cleared_q[j][2:0], 1'b0};
        if (ord_clear && ord_clear_voq == PORT_W'(j)) begin
          entered_q[j] <= '0;
          left_q[j]    <= '0;
          cleared_q[j] <= '1;
        end else begin
          if (posted_in && posted_in_voq == PORT_W'(j)) entered_q[j] <= entered_q[j] + 1'b1;
          if (posted_out && posted_out_voq == PORT_W'(j)) begin
            left_q[j] <= left_q[j] + STAMP_W'(posted_out_tlps[0]) + STAMP_W'(posted_out_tlps[1]);
          end
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SQ; s++) begin : g_order
    localparam int J = s / NUM_CLASSES;
    localparam int C = s % NUM_CLASSES;

    if (C != int'(CLS_P)) begin : g_after_posted
      logic [STAMP_W-1:0]              queued;
      logic [STAMP_W-1:0]              distance;
      logic [STAMP_W-1:0]              ahead;
      logic [        1:0][STAMP_W-1:0] ahead_q;
      logic [        1:0]              exempt_q;

      assign queued   = entered_q[J] - left_q[J];
      assign distance = ord_head[s].stamp - left_q[J];
      assign ahead    = (distance <= queued) ? distance : '0;

      // the verdict of phase 1 is used in phase 2 and seen in phase 3
      always_ff @(posedge clk) begin
        ahead_q  <= {ahead_q[0], ahead};
        exempt_q <= {exempt_q[0], ord_head[s].relax || ord_head[s].ido};
      end

      a_after_posted :
      assert property (@(posedge clk) disable iff (!rst_n || reinit)
          need[J].valid && need[J].cls == wk_class_e'(C) && !need[J].cont && phase == 2'd3 &&
          !exempt_q[1] && cleared_q[J] == '0 |-> ahead_q[1] == '0)
      else $error("head of voq %0d class %0d chosen with %0d posted tlps ahead", J, C, ahead_q[1]);

      // the formal proof of this rule assumes that a valid head changes only in phase 1
      a_head_phase :
      assert property (@(posedge clk) disable iff (!rst_n || reinit) $past(
          ord_head[s].valid
      ) && ord_head[s].valid && !flushing[J] && !$past(
          flushing[J]
      ) && phase != 2'd1 |-> ord_head[s].stamp == $past(
          ord_head[s].stamp
      ) && ord_head[s].relax == $past(
          ord_head[s].relax
      ) && ord_head[s].ido == $past(
          ord_head[s].ido
      ))
      else $error("head of voq %0d class %0d changed in phase %0d", J, C, phase);
    end
  end

endmodule
