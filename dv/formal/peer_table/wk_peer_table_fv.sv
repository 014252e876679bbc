module wk_peer_table_fv
  import wk_pkg::*;
#(
    parameter  int ENTRIES = 4,
    parameter  int AGE_W   = 3,
    parameter  int LANES   = 2,
    localparam int COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [         LANES-1:0]             enter_valid,
    input logic [         LANES-1:0][BEAT_W-1:0] enter_hdr,
    input logic [        PORT_W-1:0]             enter_src,
    input logic [         LANES-1:0]             leave_valid,
    input logic [         LANES-1:0][BEAT_W-1:0] leave_hdr,
    input logic                                  drop_valid,
    input logic                                  keep_valid,
    input logic [        BEAT_W-1:0]             verdict_hdr,
    input logic [        PORT_W-1:0]             keep_dest,
    input logic                                  flushed_valid,
    input logic [        PORT_W-1:0]             flushed_port,
    input logic                                  leave_start,
    input logic [        PORT_W-1:0]             leave_dest,
    input logic [         LANES-1:0]             leave_cell,
    input logic [         LANES-1:0]             leave_uerr,
    input logic                                  rsv_valid,
    input logic [       COUNT_W-1:0]             rsv_count,
    input logic                                  ret_valid,
    input logic [       COUNT_W-1:0]             ret_count,
    input logic                                  tick,
    input logic [         AGE_W-1:0]             age_limit,
    input logic [NUM_ROOT_PORTS-1:0]             requester_reset,
    input logic [NUM_ROOT_PORTS-1:0]             ido_cpl_en,
    input logic                                  answer,
    input logic                                  cpl_ready
);

  logic [COUNT_W-1:0] free;
  logic               aged_valid;
  logic [       15:0] aged_requester;
  logic [        7:0] aged_tag;
  logic               answer_done;
  logic               answer_dropped;
  logic               overflow;

  wk_tlp_if cpl_out ();

  assign cpl_out.ready = cpl_ready;

  wk_peer_table #(
      .PORT   (0),
      .ENTRIES(ENTRIES),
      .AGE_W  (AGE_W),
      .LANES  (LANES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_valid    (enter_valid),
      .enter_hdr      (enter_hdr),
      .enter_src      (enter_src),
      .leave_valid    (leave_valid),
      .leave_hdr      (leave_hdr),
      .drop_valid     (drop_valid),
      .keep_valid     (keep_valid),
      .verdict_hdr    (verdict_hdr),
      .keep_dest      (keep_dest),
      .flushed_valid  (flushed_valid),
      .flushed_port   (flushed_port),
      .leave_start    (leave_start),
      .leave_dest     (leave_dest),
      .leave_cell     (leave_cell),
      .leave_uerr     (leave_uerr),
      .rsv_valid      (rsv_valid),
      .rsv_count      (rsv_count),
      .ret_valid      (ret_valid),
      .ret_count      (ret_count),
      .rsv_clear      (1'b0),
      .free           (free),
      .tick           (tick),
      .age_limit      (age_limit),
      .aged_valid     (aged_valid),
      .aged_requester (aged_requester),
      .aged_tag       (aged_tag),
      .requester_reset(requester_reset),
      .ido_cpl_en     (ido_cpl_en),
      .answer         (answer),
      .answer_done    (answer_done),
      .cpl_out        (cpl_out),
      .answer_dropped (answer_dropped),
      .overflow       (overflow)
  );

  // reset in the first cycle
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // Revalidation reserves at most the free entries, a request arrives only
  // against a reservation, and a reservation returns only after its request
  // has arrived.
  logic [COUNT_W-1:0] entering;
  logic [COUNT_W-1:0] awaited_q;
  logic [COUNT_W-1:0] arrived_q;

  always_comb begin
    entering = '0;
    for (int lane = 0; lane < LANES; lane++) entering += COUNT_W'(enter_valid[lane]);
  end

  always_comb begin
    if (rst_n && !first) begin
      assume (!rsv_valid || rsv_count <= free);
      assume (entering <= awaited_q);
      assume (!ret_valid || ret_count <= arrived_q);
      assume (leave_dest < PORT_W'(NUM_PORTS));
      assume (flushed_port < PORT_W'(NUM_PORTS));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaited_q <= '0;
      arrived_q <= '0;
    end else begin
      awaited_q <= awaited_q + (rsv_valid ? rsv_count : '0) - entering;
      arrived_q <= arrived_q + entering - (ret_valid ? ret_count : '0);
    end
  end

  // properties
  logic [COUNT_W-1:0] live;

  always_comb begin
    live = '0;
    for (int index = 0; index < ENTRIES; index++) live += COUNT_W'(u_dut.valid_q[index]);
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      a_no_overflow : assert (!overflow);
      a_used : assert (u_dut.used_q == live);
      a_reserved : assert (u_dut.reserved_q == awaited_q + arrived_q);
      a_free : assert ({1'b0, free} + live + awaited_q <= (COUNT_W + 1)'(ENTRIES));
      a_slot_free_0 : assert (!u_dut.enter_go[0] || !u_dut.valid_q[u_dut.slot[0]]);
      a_slot_free_1 : assert (!u_dut.enter_go[1] || !u_dut.valid_q[u_dut.slot[1]]);
      a_slots_differ : assert (!(&u_dut.enter_go) || u_dut.slot[0] != u_dut.slot[1]);
      a_orphan_silent : assert (!cpl_out.valid || !u_dut.orphan_q[u_dut.answer_index_q]);
      a_orphan_held : assert ((u_dut.orphan_q & ~u_dut.valid_q) == '0);
      a_pending_held : assert ((u_dut.pending_q & ~u_dut.valid_q) == '0);
    end
  end

  // the byte count that an entry would answer with never grows while it holds one request
  logic [ENTRIES-1:0]       kept_q;
  logic [ENTRIES-1:0][12:0] count_q;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_count
    logic [11:0] field;
    logic [12:0] count;
    logic        entered;

    assign field = {u_dut.entry_q[index].cpl[51:48], u_dut.entry_q[index].cpl[63:56]};
    assign count = {field == '0, field};
    assign entered = (u_dut.enter_go[0] && u_dut.slot[0] == index) ||
        (u_dut.enter_go[1] && u_dut.slot[1] == index);

    always_ff @(posedge clk) begin
      if (!rst_n) kept_q[index] <= 1'b0;
      else kept_q[index] <= u_dut.valid_q[index] && !entered;
      count_q[index] <= count;
    end

    always_ff @(posedge clk) begin
      if (rst_n && !first && kept_q[index] && u_dut.valid_q[index]) begin
        a_count_down : assert (count <= count_q[index]);
      end
    end
  end

endmodule
