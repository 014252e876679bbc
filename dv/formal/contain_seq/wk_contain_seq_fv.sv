module wk_contain_seq_fv
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int FLUSH_BOUND  = 4,
    parameter int REASM_FORCE  = 3,
    parameter int REASM_BOUND  = 5,
    parameter int TAGS_BOUND   = 3,
    parameter int ANSWER_BOUND = 3,
    parameter int RAISE_BOUND  = 6,
    parameter int SETTLE       = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [NUM_ROOT_PORTS-1:0]               contain_req,
    input logic [NUM_ROOT_PORTS-1:0][REASON_W-1:0] contain_reason,
    input logic [NUM_ROOT_PORTS-1:0]               trigger,
    input logic [NUM_ROOT_PORTS-1:0]               release_port,
    input logic [NUM_ROOT_PORTS-1:0]               link_up,
    input logic [NUM_ROOT_PORTS-1:0]               hot_reset,
    input logic [     NUM_PORTS-1:0]               flush_done,
    input logic [     NUM_PORTS-1:0]               reasm_done,
    input logic                                    tags_done,
    input logic [NUM_ROOT_PORTS-1:0]               answer_done,
    input logic                                    msi_done
);

  localparam int RUN_W = 12;
  localparam int NUM_STAGES = 5;
  localparam int PASS_W = 4;

  logic             [NUM_ROOT_PORTS-1:0]                      contained;
  logic             [NUM_ROOT_PORTS-1:0]                      disagree;
  logic             [NUM_ROOT_PORTS-1:0]                      seq_active;
  wk_contain_step_e [NUM_ROOT_PORTS-1:0]                      step;
  logic             [NUM_ROOT_PORTS-1:0][       REASON_W-1:0] reason;
  logic             [NUM_ROOT_PORTS-1:0][NUM_BOUND_STEPS-1:0] forced;
  logic             [NUM_ROOT_PORTS-1:0]                      incomplete;
  logic             [NUM_ROOT_PORTS-1:0]                      flushing;
  logic             [NUM_ROOT_PORTS-1:0]                      held;
  logic             [NUM_ROOT_PORTS-1:0]                      port_contained;
  logic                                                       flush_valid;
  logic             [        PORT_W-1:0]                      flush_port;
  logic                                                       reasm_valid;
  logic             [        PORT_W-1:0]                      reasm_port;
  logic                                                       reasm_force;
  logic                                                       tags_valid;
  logic             [        PORT_W-1:0]                      tags_port;
  logic                                                       answer_valid;
  logic             [        PORT_W-1:0]                      answer_port;
  logic                                                       msi_req;
  logic             [        PORT_W-1:0]                      msi_port;

  wk_contain_seq #(
      .FLUSH_BOUND (FLUSH_BOUND),
      .REASM_FORCE (REASM_FORCE),
      .REASM_BOUND (REASM_BOUND),
      .TAGS_BOUND  (TAGS_BOUND),
      .ANSWER_BOUND(ANSWER_BOUND),
      .RAISE_BOUND (RAISE_BOUND),
      .SETTLE      (SETTLE)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .contain_req   (contain_req),
      .contain_reason(contain_reason),
      .trigger       (trigger),
      .release_port  (release_port),
      .link_up       (link_up),
      .hot_reset     (hot_reset),
      .contained     (contained),
      .disagree      (disagree),
      .seq_active    (seq_active),
      .step          (step),
      .reason        (reason),
      .forced        (forced),
      .incomplete    (incomplete),
      .flushing      (flushing),
      .held          (held),
      .port_contained(port_contained),
      .flush_valid   (flush_valid),
      .flush_port    (flush_port),
      .flush_done    (flush_done),
      .reasm_valid   (reasm_valid),
      .reasm_port    (reasm_port),
      .reasm_force   (reasm_force),
      .reasm_done    (reasm_done),
      .tags_valid    (tags_valid),
      .tags_port     (tags_port),
      .tags_done     (tags_done),
      .answer_valid  (answer_valid),
      .answer_port   (answer_port),
      .answer_done   (answer_done),
      .msi_req       (msi_req),
      .msi_port      (msi_port),
      .msi_done      (msi_done)
  );

  // reset in the first cycle, then the units and software answer anything
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // cycles each valid has been high, and each stage held
  logic [RUN_W-1:0] flush_run;
  logic [RUN_W-1:0] reasm_run;
  logic [RUN_W-1:0] tags_run;
  logic [RUN_W-1:0] answer_run;
  logic [NUM_STAGES-1:0][RUN_W-1:0] busy_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_run  <= '0;
      reasm_run  <= '0;
      tags_run   <= '0;
      answer_run <= '0;
      busy_run   <= '0;
    end else begin
      flush_run  <= flush_valid ? flush_run + 1'b1 : '0;
      reasm_run  <= reasm_valid ? reasm_run + 1'b1 : '0;
      tags_run   <= tags_valid ? tags_run + 1'b1 : '0;
      answer_run <= answer_valid ? answer_run + 1'b1 : '0;
      for (int s = 0; s < NUM_STAGES; s++) begin
        busy_run[s] <= u_dut.busy_q[s] ? busy_run[s] + 1'b1 : '0;
      end
    end
  end

  // grants of a stage to other ports while a port waits for it
  logic [NUM_STAGES-1:0][NUM_ROOT_PORTS-1:0][PASS_W-1:0] passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          if (!u_dut.waiting[s][p]) passed[s][p] <= '0;
          else if (u_dut.grant[s] && u_dut.pick[s] != 3'(p)) passed[s][p] <= passed[s][p] + 1'b1;
        end
      end
    end
  end

  // The sequence bound follows from these two: a stage is held for at most its
  // raise bound and valid bound, and a port waiting for a stage sees at most
  // seven grants to other ports.
  logic [NUM_STAGES-1:0] held_long;
  logic [NUM_STAGES-1:0] passed_often;

  always_comb begin
    for (int s = 0; s < NUM_STAGES - 1; s++) begin
      held_long[s] = u_dut.busy_q[s] && busy_run[s] >= RUN_W'(RAISE_BOUND + u_dut.BOUND[s] + 1);
    end
    held_long[NUM_STAGES-1] = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      passed_often[s] = 1'b0;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (passed[s][p] >= PASS_W'(NUM_ROOT_PORTS)) passed_often[s] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !first) begin
      a_flush_bound : assert (!flush_valid || flush_run < RUN_W'(FLUSH_BOUND));
      a_reasm_bound : assert (!reasm_valid || reasm_run < RUN_W'(REASM_BOUND));
      a_tags_bound : assert (!tags_valid || tags_run < RUN_W'(TAGS_BOUND));
      a_answer_bound : assert (!answer_valid || answer_run < RUN_W'(ANSWER_BOUND));
`ifndef TURNS
      a_stage_held : assert (held_long == '0);
`else
      a_passed : assert (passed_often == '0);
`endif
      a_force_in_step : assert (!reasm_force || reasm_valid);
      a_root_ports : assert (flush_port < PORT_W'(NUM_ROOT_PORTS));
    end
  end

endmodule
