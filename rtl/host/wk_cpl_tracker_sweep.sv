module wk_cpl_tracker_sweep
  import wk_pkg::*;
  import wk_cpl_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              tick,
    input logic [TICK_W-1:0] now,

    // containment of one port
    input  logic              tags_valid,
    input  logic [PORT_W-1:0] tags_port,
    output logic              tags_done,

    // requests of input 8 ended by its reinitialization, or dropped before they entered
    input logic                purge,
    input logic                drop,
    input logic [NUM_TAGS-1:0] purged,

    // voted tag store
    input wk_tag_state_t [NUM_TAGS-1:0]             state,
    input logic          [NUM_TAGS-1:0][TICK_W-1:0] stamp,
    input wk_tag_req_t   [NUM_TAGS-1:0]             req,

    // a newly allocated tag cancels a visit of its index
    input logic          alloc_we,
    input wk_tag_index_t alloc_index,

    // end candidate, held until the commit stage takes or drops it
    output logic          candidate_valid,
    output wk_tag_index_t candidate_index,
    output wk_tag_gen_t   candidate_gen,
    output logic          candidate_timeout,
    input  logic          candidate_done,

    output logic disagree
);

  typedef struct packed {
    wk_tag_index_t    index;
    logic [PASS_W-1:0] tick_left;
    logic [PASS_W-1:0] contain_left;
    logic [PASS_W-1:0] purge_left;
    wk_contain_pass_e contain_pass;
  } sweep_ctrl_t;

  typedef struct packed {
    logic              valid;
    wk_tag_index_t     index;
    logic              contain;
    logic              purged;
    logic [TICK_W-1:0] stamp;
    wk_tag_state_t     state;
    logic [PORT_W-1:0] port;
  } sweep_visit_t;

  typedef struct packed {
    logic          valid;
    wk_tag_index_t index;
    wk_tag_gen_t   gen;
    logic          timeout;
    logic          contain;
  } sweep_candidate_t;

  sweep_ctrl_t                   ctrl;
  sweep_ctrl_t                   ctrl_next;
  sweep_visit_t                  visit;
  sweep_visit_t                  visit_next;
  sweep_candidate_t              candidate;
  sweep_candidate_t              candidate_next;
  logic                          ctrl_disagree;
  logic                          visit_disagree;
  logic                          candidate_disagree;

  logic                          advance;
  logic                          visit_go;
  logic             [TICK_W-1:0] elapsed;
  logic                          expired;
  logic                          port_hit;
  logic                          contain_busy;

  // a pass starts in the tick cycle itself, and its first visit sees the new time in S1
  assign advance = !candidate.valid || candidate_done;
  assign visit_go = advance &&
      (tick || ctrl.tick_left != '0 || ctrl.contain_left != '0 || ctrl.purge_left != '0);

  // visit position and passes
  always_comb begin
    ctrl_next = ctrl;
    if (visit_go) ctrl_next.index = ctrl.index + wk_tag_index_t'(1);

    if (tick) ctrl_next.tick_left = PASS_VISITS - PASS_W'(visit_go);
    else if (visit_go && ctrl.tick_left != '0) ctrl_next.tick_left = ctrl.tick_left - PASS_W'(1);

    if (visit_go && ctrl.contain_left != '0) begin
      ctrl_next.contain_left = ctrl.contain_left - PASS_W'(1);
    end

    // the marks are written at the end of the purge or drop cycle, so its own visit does not count
    if (purge || drop) ctrl_next.purge_left = PASS_VISITS;
    else if (visit_go && ctrl.purge_left != '0) ctrl_next.purge_left = ctrl.purge_left - PASS_W'(1);

    unique case (ctrl.contain_pass)
      CONTAIN_PASS_RUN: begin
        if (!tags_valid) begin
          ctrl_next.contain_pass = CONTAIN_PASS_IDLE;
          ctrl_next.contain_left = '0;
        end else if (ctrl.contain_left == '0 && !contain_busy) begin
          ctrl_next.contain_pass = CONTAIN_PASS_DONE;
        end
      end
      CONTAIN_PASS_DONE: begin
        if (!tags_valid) ctrl_next.contain_pass = CONTAIN_PASS_IDLE;
      end
      default: begin
        if (tags_valid) begin
          ctrl_next.contain_pass = CONTAIN_PASS_RUN;
          ctrl_next.contain_left = PASS_VISITS;
        end
      end
    endcase
  end

  assign contain_busy = (visit.valid && visit.contain) || (candidate.valid && candidate.contain);
  assign tags_done    = ctrl.contain_pass == CONTAIN_PASS_DONE && tags_valid;

  // visit, S0
  always_comb begin
    visit_next = visit;
    if (advance) begin
      visit_next.valid   = visit_go;
      visit_next.index   = ctrl.index;
      visit_next.contain = ctrl.contain_left != '0;
      visit_next.purged  = purged[ctrl.index];
      visit_next.stamp   = stamp[ctrl.index];
      visit_next.state   = state[ctrl.index];
      visit_next.port    = req[ctrl.index].port;
    end
    if (alloc_we && alloc_index == visit_next.index) visit_next.valid = 1'b0;
  end

  // expiry and port tests, S1
  assign elapsed = now - visit.stamp;
  assign expired = visit.state.valid && !elapsed[TICK_W-1];
  assign port_hit = (visit.contain && visit.state.valid && visit.port == tags_port) ||
      (visit.purged && visit.state.valid);

  always_comb begin
    candidate_next = candidate;
    if (advance) begin
      candidate_next.valid   = visit.valid && (expired || port_hit);
      candidate_next.index   = visit.index;
      candidate_next.gen     = visit.state.gen;
      candidate_next.timeout = expired;
      candidate_next.contain = visit.contain;
    end
    if (alloc_we && alloc_index == candidate_next.index) candidate_next.valid = 1'b0;
  end

  // the sweeper is triplicated as a whole, so one upset can neither skip nor invent an end
  wk_tmr_reg #(
      .WIDTH($bits(sweep_ctrl_t))
  ) u_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (ctrl_next),
      .q       (ctrl),
      .disagree(ctrl_disagree)
  );

  wk_tmr_reg #(
      .WIDTH($bits(sweep_visit_t))
  ) u_visit (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (visit_next),
      .q       (visit),
      .disagree(visit_disagree)
  );

  wk_tmr_reg #(
      .WIDTH($bits(sweep_candidate_t))
  ) u_candidate (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (candidate_next),
      .q       (candidate),
      .disagree(candidate_disagree)
  );

  assign candidate_valid   = candidate.valid;
  assign candidate_index   = candidate.index;
  assign candidate_gen     = candidate.gen;
  assign candidate_timeout = candidate.timeout;
  assign disagree          = ctrl_disagree || visit_disagree || candidate_disagree;

endmodule
