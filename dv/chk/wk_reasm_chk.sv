module wk_reasm_chk
  import wk_pkg::*;
#(
    parameter int OUTPUT = 0
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic      [    PHASE_W-1:0]                  phase,
    input logic                                         cell_valid,
    input logic      [     PORT_W-1:0]                  cell_src,
    input logic                                         second_kill,
    input logic                                         sel_valid,
    input logic      [     PORT_W-1:0]                  sel_src,
    input logic                                         rsv_valid,
    input logic      [  POOL_CELL_W:0]                  available,
    input logic      [  POOL_CELL_W:0]                  free_count,
    input logic                                         out_valid,
    input logic                                         out_ready,
    input logic      [     BEAT_W-1:0]                  out_data,
    input logic                                         out_sop,
    input logic                                         out_eop,
    input logic      [   NBYTES_W-1:0]                  out_nbytes,
    input logic                                         out_nullify,
    input logic                                         reasm_valid,
    input logic                                         reasm_done,
    input logic                                         protocol_error,
    input logic                                         list_collision,
    input logic                                         overflow,
    input logic                                         bank0_read,
    input logic                                         bank0_write,
    input logic                                         take_two,
    input logic      [POOL_CELL_W-1:0]                  take_last,
    input logic      [POOL_CELL_W-1:0]                  take_link,
    input logic                                         scrub_req,
    input logic                                         scrub_ack,
    input logic                                         scrub_ready,
    input logic                                         discard_valid,
    input logic                                         force_abort,
    input logic                                         reinit,
    input logic                                         scan_walking,
    input logic      [NUM_CLASSES-1:0][POOL_CELL_W+2:0] held,
    input logic                                         tlp_gone,
    input wk_class_e                                    gone_cls,
    input logic      [NUM_CLASSES-1:0][POOL_CELL_W+4:0] busy_count,
    input logic      [NUM_CLASSES-1:0][POOL_CELL_W+2:0] queue_hits,
    input logic      [NUM_CLASSES-1:0][POOL_CELL_W+2:0] context_hits,
    input logic      [NUM_CLASSES-1:0][            3:0] fifo_bad
);

  localparam int ARRIVE = XBAR_SEL_DELAY + 1;

  // cells arrive where the grant said, on whole timeslots, so a grant falls in
  // the phase that puts beat 0 of its cells in phase 0
  localparam logic [PHASE_W-1:0] GRANT_PHASE = PHASE_W'(CELL_BEATS - XBAR_SEL_DELAY - 1);

  a_sel_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> phase == GRANT_PHASE)
  else $error("wk_reasm %0d: grant outside its phase", OUTPUT);

  // the arrival keeps no kill bit for lane 1, whose cell never starts a tlp
  a_second_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) !second_kill)
  else $error("wk_reasm %0d: kill on lane 1", OUTPUT);

  logic [ARRIVE+CELL_BEATS-1:0]             grant_q;
  logic [ARRIVE+CELL_BEATS-1:0][PORT_W-1:0] grant_src_q;
  logic                                     expect_cell;
  logic [           PORT_W-1:0]             expect_src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q     <= '0;
      grant_src_q <= '0;
    end else begin
      grant_q     <= {grant_q[ARRIVE+CELL_BEATS-2:0], sel_valid};
      grant_src_q <= {grant_src_q[ARRIVE+CELL_BEATS-2:0], sel_src};
    end
  end

  always_comb begin
    expect_cell = 1'b0;
    expect_src  = '0;
    for (int beat = 0; beat < CELL_BEATS; beat++) begin
      if (grant_q[ARRIVE-1+beat]) begin
        expect_cell = 1'b1;
        expect_src  = grant_src_q[ARRIVE-1+beat];
      end
    end
  end

  a_cell_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid == expect_cell && (!cell_valid || cell_src == expect_src))
  else $error("wk_reasm %0d: cell beat without a grant, or from the wrong input", OUTPUT);

  a_cell_start_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !$past(
      cell_valid
  ) |-> phase == 2'd0)
  else $error("wk_reasm %0d: cell starts outside phase 0", OUTPUT);

  // pool space
  a_no_grant_without_space :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_valid |-> available != '0)
  else $error("wk_reasm %0d: grant with no free pool cell", OUTPUT);

  a_space_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      available <= (POOL_CELL_W + 1)'(POOL_CELLS) && available <= free_count)
  else $error("wk_reasm %0d: pool space %0d beyond %0d free cells", OUTPUT, available, free_count);

  a_free_for_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_valid && phase == 2'd0 |-> free_count != '0)
  else $error("wk_reasm %0d: cell arrived with an empty free list", OUTPUT);

  // output stream
  // a forced step drops a beat that the egress has not taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || force_abort)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_sop
  ) && $stable(
      out_eop
  ) && $stable(
      out_nbytes
  ))
  else $error("wk_reasm %0d: output beat changed before it was taken", OUTPUT);

  a_out_nullify_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && out_nullify |=> out_nullify)
  else $error("wk_reasm %0d: nullify withdrawn", OUTPUT);

  a_out_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid)
  else $error("wk_reasm %0d: output valid in reset", OUTPUT);

  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || force_abort) open_q <= 1'b0;
    else if (out_valid && out_ready) open_q <= !out_eop;
  end

  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_sop == !open_q)
  else $error("wk_reasm %0d: sop out of place", OUTPUT);

  a_nbytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_nbytes != '0 && out_nbytes <= NBYTES_W'(BEAT_BYTES) &&
      (out_eop || out_nbytes == NBYTES_W'(BEAT_BYTES)))
  else $error("wk_reasm %0d: bad byte count", OUTPUT);

  // bookkeeping
  a_no_protocol_error :
  assert property (@(posedge clk) disable iff (!rst_n) !protocol_error)
  else $error("wk_reasm %0d: cells broke the reassembly rules", OUTPUT);

  a_one_list_update :
  assert property (@(posedge clk) disable iff (!rst_n) !list_collision)
  else $error("wk_reasm %0d: two list updates in one cycle", OUTPUT);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else $error("wk_reasm %0d: output fifo overflow", OUTPUT);

  // second short-cell read in the scrub cycle of bank 0
  a_scrub_cycle_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) phase == 2'd1 |-> !bank0_write)
  else $error("wk_reasm %0d: bank 0 written in its scrub cycle", OUTPUT);

  a_scrub_cycle_left :
  assert property (@(posedge clk) disable iff (!rst_n) phase == 2'd1 && $past(
      scrub_req
  ) |-> !bank0_read)
  else $error("wk_reasm %0d: second read in a scrub cycle that the scrubber waits for", OUTPUT);

  a_second_only_root :
  assert property (@(posedge clk) disable iff (!rst_n) take_two |-> OUTPUT != HOST_PORT)
  else $error("wk_reasm %0d: second read at the host output", OUTPUT);

  a_second_is_next :
  assert property (@(posedge clk) disable iff (!rst_n) take_two |-> take_last == take_link)
  else $error("wk_reasm %0d: second cell taken is not the one behind the head", OUTPUT);

  // a waiting scrub request is answered within three timeslots, a write-back included
  localparam int SCRUB_WAIT = 3 * CELL_BEATS;

  int scrub_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !scrub_ready || !scrub_req || scrub_ack) scrub_wait_q <= 0;
    else scrub_wait_q <= scrub_wait_q + 1;
  end

  a_scrub_answered :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_wait_q <= SCRUB_WAIT)
  else $error("wk_reasm %0d: bank 0 scrub request waited %0d cycles", OUTPUT, scrub_wait_q);

  // step 3 ends within a fixed number of cycles plus one per discard it reports and one per
  // cycle of the pool scan
  localparam int STEP_CYCLES = 48;

  int step_cycles_q;
  int step_discards_q;
  int step_scan_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !reasm_valid || reasm_done) begin
      step_cycles_q   <= 0;
      step_discards_q <= 0;
      step_scan_q     <= 0;
    end else begin
      step_cycles_q   <= step_cycles_q + 1;
      step_discards_q <= step_discards_q + int'(discard_valid);
      step_scan_q     <= step_scan_q + int'(scan_walking);
    end
  end

  a_step_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_cycles_q <= STEP_CYCLES + step_discards_q + step_scan_q)
  else
    $error(
        "wk_reasm %0d: step 3 still running after %0d cycles, %0d discards and %0d scan cycles",
        OUTPUT,
        step_cycles_q,
        step_discards_q,
        step_scan_q
    );

  // scan of a dropped pool, one cell a cycle and one cycle to pick each busy context
  localparam int SCAN_CYCLES = POOL_CELLS + 2 * NUM_PORTS + 4;

  int scan_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !scan_walking) scan_cycles_q <= 0;
    else scan_cycles_q <= scan_cycles_q + 1;
  end

  a_scan_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) scan_cycles_q <= SCAN_CYCLES)
  else $error("wk_reasm %0d: pool scan still walking after %0d cycles", OUTPUT, scan_cycles_q);

  a_scan_root_only :
  assert property (@(posedge clk) disable iff (!rst_n) scan_walking |-> OUTPUT != HOST_PORT)
  else $error("wk_reasm %0d: pool scan at the host output", OUTPUT);

  // the tlps moved to the uncorrectable count are among those the drop counts by class
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_scan_class
    int held_left;
    int from_pool;

    assign held_left = int'(held[cls]) - int'(tlp_gone && gone_cls == wk_class_e'(cls));
    assign from_pool = int'(queue_hits[cls]) + int'(fifo_bad[cls]);

    a_scan_within_held :
    assert property (@(posedge clk) disable iff (!rst_n) reinit |-> from_pool <= held_left)
    else
      $error(
          "wk_reasm %0d class %0d: %0d tlps marked uncorrectable of %0d held",
          OUTPUT,
          cls,
          from_pool,
          held_left
      );

    a_scan_within_contexts :
    assert property (@(posedge clk) disable iff (!rst_n)
        reinit |-> int'(context_hits[cls]) <= int'(busy_count[cls]))
    else
      $error(
          "wk_reasm %0d class %0d: %0d partial tlps marked uncorrectable of %0d",
          OUTPUT,
          cls,
          context_hits[cls],
          busy_count[cls]
      );

    a_fifo_bad_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_bad[cls]) <= 12)
    else
      $error("wk_reasm %0d class %0d: %0d bad tlps in a 12-beat fifo", OUTPUT, cls, fifo_bad[cls]);
  end

  a_done_only_asked :
  assert property (@(posedge clk) disable iff (!rst_n) reasm_done |-> reasm_valid)
  else $error("wk_reasm %0d: reasm_done without reasm_valid", OUTPUT);

endmodule
