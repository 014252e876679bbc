module wk_order_fv
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int CLASS = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           head_valid,
    input logic                           head_cont,
    input logic                           head_relax,
    input logic                           head_ido,
    input logic [STAMP_W-1:0]             head_stamp,
    input logic                           posted_in,
    input logic [ PORT_W-1:0]             posted_in_voq,
    input logic                           posted_out,
    input logic [ PORT_W-1:0]             posted_out_voq,
    input logic [        1:0][TLPS_W-1:0] posted_out_tlps
);

  localparam int HEAD_SQ = NUM_CLASSES * 0 + CLASS;
  // a posted tlp takes at least a quarter cell, and the head one cell
  localparam int MAX_QUEUED = (VOQ_CELLS - 1) * CELL_BEATS;

  // inputs of the ordering engine left undriven here are free in every cycle
  wk_order_if ord ();
  wk_sched_if sched ();
  wk_credit_if credit[NUM_PORTS] ();
  wk_blk_cfg_if blk ();

  logic [     NUM_PORTS-1:0] rcb_128;
  logic                      input_held;
  logic [NUM_ROOT_PORTS-1:0] stall_event;
  logic [       PHASE_W-1:0] phase;

  wk_order #(
      .INPUT(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ord        (ord),
      .sched      (sched),
      .credit     (credit),
      .blk        (blk),
      .input_held (input_held),
      .rcb_128    (rcb_128),
      .stall_event(stall_event)
  );

  // timeslot phase as the scheduler counts it
  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  assign sched.phase = phase;

  // the head of one class of voq 0 and the posted events, the rest free
  assign ord.head[HEAD_SQ].valid = head_valid;
  assign ord.head[HEAD_SQ].cont = head_cont;
  assign ord.head[HEAD_SQ].relax = head_relax;
  assign ord.head[HEAD_SQ].ido = head_ido;
  assign ord.head[HEAD_SQ].stamp = head_stamp;
  assign ord.posted_in = posted_in;
  assign ord.posted_in_voq = posted_in_voq;
  assign ord.posted_out = posted_out;
  assign ord.posted_out_voq = posted_out_voq;
  assign ord.posted_out_tlps = posted_out_tlps;
  assign ord.clear = 1'b0;
  assign ord.reinit = 1'b0;

  // reset in the first cycle
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // posted tlps of voq 0 that entered and left, as counts modulo the stamp width
  logic               in_0;
  logic               out_0;
  logic [   TLPS_W:0] out_count;
  logic [STAMP_W-1:0] entered_q;
  logic [STAMP_W-1:0] left_q;
  logic [STAMP_W-1:0] queued;

  assign in_0 = posted_in && posted_in_voq == '0;
  assign out_0 = posted_out && posted_out_voq == '0;
  assign out_count = (TLPS_W + 1)'(posted_out_tlps[0]) + (TLPS_W + 1)'(posted_out_tlps[1]);
  assign queued = entered_q - left_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_q <= '0;
      left_q    <= '0;
    end else begin
      if (in_0) entered_q <= entered_q + 1'b1;
      if (out_0) left_q <= left_q + STAMP_W'(out_count);
    end
  end

  // The store leaves at most MAX_QUEUED posted tlps queued, sends only
  // queued ones, and changes a valid head only in phase 1, after the grant
  // of phase 0 has taken the old one. A head keeps its fields while valid.
  always_comb begin
    if (rst_n && !first) begin
      assume (!in_0 || queued < STAMP_W'(MAX_QUEUED));
      assume (!out_0 || STAMP_W'(out_count) <= queued);
    end
  end

  always_ff @(posedge clk) begin
    if (!first && $past(rst_n) && $past(head_valid) && head_valid && phase != 2'd1) begin
      assume (head_cont == $past(head_cont) && head_relax == $past(head_relax) &&
              head_ido == $past(head_ido) && head_stamp == $past(head_stamp));
    end
  end

  // Posted tlps ahead of the head: its stamp less the posted ones that have
  // left, when that is within the queue. Any other stamp belongs to a tlp
  // older than every queued posted one.
  logic [STAMP_W-1:0] distance;
  logic [STAMP_W-1:0] ahead;

  assign distance = head_stamp - left_q;
  assign ahead = (distance <= queued) ? distance : '0;

  // properties
  logic head_chosen;

  assign head_chosen = sched.need[0].valid && sched.need[0].cls == wk_class_e'(CLASS) && !sched.need[0].cont;

  always_ff @(posedge clk) begin
    if (rst_n && !first && $past(rst_n)) begin
      a_queued : assert (queued <= STAMP_W'(MAX_QUEUED));
      a_counts : assert (u_dut.posted_in_q[0] == entered_q && u_dut.posted_out_q[0] == left_q);
      a_after_posted :
      assert (!(head_chosen && $past(
          phase
      ) == 2'd2 && !$past(
          head_relax, 2
      ) && !$past(
          head_ido, 2
      )) || $past(
          ahead, 2
      ) == '0);
    end
  end

endmodule
