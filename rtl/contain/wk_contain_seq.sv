module wk_contain_seq
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int FLUSH_BOUND  = CONTAIN_FLUSH_BOUND,
    parameter int REASM_FORCE  = CONTAIN_REASM_FORCE,
    parameter int REASM_BOUND  = CONTAIN_REASM_BOUND,
    parameter int TAGS_BOUND   = CONTAIN_TAGS_BOUND,
    parameter int ANSWER_BOUND = CONTAIN_ANSWER_BOUND,
    parameter int RAISE_BOUND  = CONTAIN_RAISE_BOUND,
    parameter int SETTLE       = CONTAIN_SETTLE
) (
    input logic clk,
    input logic rst_n,

    // starts, releases and port resets
    input logic [NUM_ROOT_PORTS-1:0]               contain_req,
    input logic [NUM_ROOT_PORTS-1:0][REASON_W-1:0] contain_reason,
    input logic [NUM_ROOT_PORTS-1:0]               trigger,
    input logic [NUM_ROOT_PORTS-1:0]               release_port,
    input logic [NUM_ROOT_PORTS-1:0]               link_up,
    input logic [NUM_ROOT_PORTS-1:0]               hot_reset,

    // port state
    output logic             [NUM_ROOT_PORTS-1:0]                      contained,
    output logic             [NUM_ROOT_PORTS-1:0]                      disagree,
    output logic             [NUM_ROOT_PORTS-1:0]                      seq_active,
    output wk_contain_step_e [NUM_ROOT_PORTS-1:0]                      step,
    output logic             [NUM_ROOT_PORTS-1:0][       REASON_W-1:0] reason,
    output logic             [NUM_ROOT_PORTS-1:0][NUM_BOUND_STEPS-1:0] forced,
    output logic             [NUM_ROOT_PORTS-1:0]                      incomplete,
    output logic             [NUM_ROOT_PORTS-1:0]                      flushing,
    output logic             [NUM_ROOT_PORTS-1:0]                      held,
    output logic             [NUM_ROOT_PORTS-1:0]                      port_contained,

    // flush handshakes
    output logic                      flush_valid,
    output logic [        PORT_W-1:0] flush_port,
    input  logic [     NUM_PORTS-1:0] flush_done,
    output logic                      reasm_valid,
    output logic [        PORT_W-1:0] reasm_port,
    output logic                      reasm_force,
    input  logic [     NUM_PORTS-1:0] reasm_done,
    output logic                      tags_valid,
    output logic [        PORT_W-1:0] tags_port,
    input  logic                      tags_done,
    output logic                      answer_valid,
    output logic [        PORT_W-1:0] answer_port,
    input  logic [NUM_ROOT_PORTS-1:0] answer_done,

    // msi of the port in step 5
    output logic              msi_req,
    output logic [PORT_W-1:0] msi_port,
    input  logic              msi_done
);

  localparam int INDEX_W = $clog2(NUM_ROOT_PORTS);
  localparam int SETTLE_W = $clog2(SETTLE);
  localparam int NUM_STAGES = 5;

  // a stage is a step that one port at a time can hold
  typedef enum logic [2:0] {
    STAGE_FLUSH  = 3'd0,
    STAGE_REASM  = 3'd1,
    STAGE_TAGS   = 3'd2,
    STAGE_ANSWER = 3'd3,
    STAGE_LOG    = 3'd4,
    STAGE_IDLE   = 3'd5
  } stage_e;

  localparam logic [NUM_STAGES-1:0][CONTAIN_BOUND_W-1:0] BOUND = {
    CONTAIN_BOUND_W'(0),
    CONTAIN_BOUND_W'(ANSWER_BOUND - 1),
    CONTAIN_BOUND_W'(TAGS_BOUND - 1),
    CONTAIN_BOUND_W'(REASM_BOUND - 1),
    CONTAIN_BOUND_W'(FLUSH_BOUND - 1)
  };

  // ports
  stage_e [NUM_ROOT_PORTS-1:0]                      stage_q;
  logic   [NUM_ROOT_PORTS-1:0]                      taken_q;
  logic   [NUM_ROOT_PORTS-1:0]                      notify_q;
  logic   [NUM_ROOT_PORTS-1:0][       SETTLE_W-1:0] settle_q;
  logic   [NUM_ROOT_PORTS-1:0][NUM_BOUND_STEPS-1:0] forced_q;
  logic   [NUM_ROOT_PORTS-1:0]                      incomplete_q;
  logic   [NUM_ROOT_PORTS-1:0]                      link_up_q;
  logic   [NUM_ROOT_PORTS-1:0]                      hot_reset_q;

  // stages
  logic   [    NUM_STAGES-1:0]                      busy_q;
  logic   [    NUM_STAGES-1:0]                      raised_q;
  logic   [    NUM_STAGES-1:0][        INDEX_W-1:0] owner_q;
  logic   [    NUM_STAGES-1:0][CONTAIN_BOUND_W-1:0] count_q;
  logic                                             force_q;

  // registered done bits
  logic   [     NUM_PORTS-1:0]                      flush_done_q;
  logic   [     NUM_PORTS-1:0]                      reasm_done_q;
  logic                                             tags_done_q;
  logic   [NUM_ROOT_PORTS-1:0]                      answer_done_q;

  logic   [NUM_ROOT_PORTS-1:0]                      release_ok;
  logic   [NUM_ROOT_PORTS-1:0]                      start;
  logic   [NUM_ROOT_PORTS-1:0]                      port_reset;
  logic   [NUM_ROOT_PORTS-1:0]                      queue;
  logic   [    NUM_STAGES-1:0]                      done_low;
  logic   [    NUM_STAGES-1:0]                      done_high;
  logic   [    NUM_STAGES-1:0]                      expire;
  logic   [    NUM_STAGES-1:0]                      raise;
  logic   [    NUM_STAGES-1:0]                      finish;
  logic   [    NUM_STAGES-1:0][ NUM_ROOT_PORTS-1:0] waiting;
  logic   [    NUM_STAGES-1:0]                      grant;
  logic   [    NUM_STAGES-1:0][        INDEX_W-1:0] pick;

  // per port
  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    assign seq_active[p] = stage_q[p] != STAGE_IDLE || notify_q[p];
    assign flushing[p] = stage_q[p] inside {STAGE_FLUSH, STAGE_REASM, STAGE_TAGS, STAGE_ANSWER};
    assign held[p] = stage_q[p] == STAGE_FLUSH;
    assign forced[p] = forced_q[p];
    assign incomplete[p] = incomplete_q[p];

    // a release and a new error in one cycle leave the port contained again
    assign release_ok[p] = release_port[p] && contained[p] && !seq_active[p];
    assign start[p] = (contain_req[p] || trigger[p]) && (!contained[p] || release_ok[p]);
    assign port_reset[p] = ((link_up_q[p] && !link_up[p]) || (hot_reset[p] && !hot_reset_q[p])) &&
        !contained[p];
    assign queue[p] = (start[p] || port_reset[p]) && stage_q[p] == STAGE_IDLE;

    wk_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_contained (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (start[p] || release_ok[p]),
        .d       (start[p]),
        .q       (contained[p]),
        .disagree(disagree[p])
    );

    // stage of the port
    logic   ends;
    logic   taken;
    stage_e here;
    stage_e slot;

    assign here  = stage_q[p];
    assign slot  = here == STAGE_IDLE ? STAGE_LOG : here;
    assign ends  = taken_q[p] && here != STAGE_IDLE && finish[slot] && owner_q[slot] == INDEX_W'(p);
    assign taken = !taken_q[p] && here != STAGE_IDLE && grant[slot] && pick[slot] == INDEX_W'(p);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_q[p]      <= STAGE_IDLE;
        taken_q[p]      <= 1'b0;
        notify_q[p]     <= 1'b0;
        forced_q[p]     <= '0;
        incomplete_q[p] <= 1'b0;
        reason[p]       <= '0;
      end else begin
        if (queue[p]) begin
          stage_q[p]      <= STAGE_FLUSH;
          taken_q[p]      <= 1'b0;
          forced_q[p]     <= '0;
          incomplete_q[p] <= 1'b0;
        end else if (ends) begin
          taken_q[p] <= 1'b0;
          unique case (here)
            STAGE_FLUSH:  stage_q[p] <= STAGE_REASM;
            STAGE_REASM:  stage_q[p] <= STAGE_TAGS;
            STAGE_TAGS:   stage_q[p] <= STAGE_ANSWER;
            STAGE_ANSWER: stage_q[p] <= (notify_q[p] || start[p]) ? STAGE_LOG : STAGE_IDLE;
            default:      stage_q[p] <= STAGE_IDLE;
          endcase
          if (here != STAGE_LOG && !(raised_q[slot] && done_high[slot])) incomplete_q[p] <= 1'b1;
          if (here != STAGE_LOG && expire[slot]) forced_q[p][slot[1:0]] <= 1'b1;
          if (here == STAGE_REASM && force_q) forced_q[p][BOUND_REASM] <= 1'b1;
        end else if (taken) begin
          taken_q[p] <= 1'b1;
        end

        notify_q[p] <= (notify_q[p] && !(ends && here == STAGE_LOG)) || start[p];
        if (start[p]) reason[p] <= contain_req[p] ? contain_reason[p] : REASON_TRIGGER;
      end
    end

    // grants issued before the stop may still be crossing toward the port, so the
    // reassembly step waits out the scheduler and crossbar pipeline from the flush
    always_ff @(posedge clk) begin
      if (!rst_n || here == STAGE_IDLE) settle_q[p] <= '0;
      else if (here == STAGE_FLUSH && !(raised_q[STAGE_FLUSH] && owner_q[STAGE_FLUSH] == INDEX_W'(p)))
        settle_q[p] <= '0;
      else if (settle_q[p] != '1) settle_q[p] <= settle_q[p] + 1'b1;
    end

    always_comb begin
      unique case (here)
        STAGE_IDLE:   step[p] = contained[p] ? CONTAIN_HELD : CONTAIN_IDLE;
        STAGE_FLUSH: begin
          if (taken_q[p]) step[p] = CONTAIN_FLUSH;
          else step[p] = contained[p] ? CONTAIN_STOP : CONTAIN_IDLE;
        end
        STAGE_REASM:  step[p] = CONTAIN_REASM;
        STAGE_TAGS:   step[p] = CONTAIN_TAGS;
        STAGE_ANSWER: step[p] = CONTAIN_ANSWER;
        default:      step[p] = CONTAIN_LOG;
      endcase
    end

    for (genvar s = 0; s < NUM_STAGES; s++) begin : g_wait
      assign waiting[s][p] = stage_q[p] == stage_e'(s) && !taken_q[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q     <= '0;
      hot_reset_q   <= '0;
      flush_done_q  <= '0;
      reasm_done_q  <= '0;
      tags_done_q   <= 1'b0;
      answer_done_q <= '0;
    end else begin
      link_up_q     <= link_up;
      hot_reset_q   <= hot_reset;
      flush_done_q  <= flush_done;
      reasm_done_q  <= reasm_done;
      tags_done_q   <= tags_done;
      answer_done_q <= answer_done;
    end
  end

  // each valid rises once its done bits are low and is held until all are high
  always_comb begin
    done_low[STAGE_FLUSH] = flush_done_q == '0;
    done_high[STAGE_FLUSH] = &flush_done_q;
    done_low[STAGE_REASM] = reasm_done_q == '0 && settle_q[owner_q[STAGE_REASM]] == '1;
    done_high[STAGE_REASM] = &reasm_done_q;
    done_low[STAGE_TAGS] = !tags_done_q;
    done_high[STAGE_TAGS] = tags_done_q;
    done_low[STAGE_ANSWER] = !answer_done_q[owner_q[STAGE_ANSWER]];
    done_high[STAGE_ANSWER] = answer_done_q[owner_q[STAGE_ANSWER]];
    done_low[STAGE_LOG] = !msi_done;
    done_high[STAGE_LOG] = msi_done;
  end

  // one port per stage, served in turn after the last one
  function automatic logic [INDEX_W-1:0] next_after(logic [NUM_ROOT_PORTS-1:0] ports,
                                                    logic [INDEX_W-1:0] last);
    logic [NUM_ROOT_PORTS-1:0] rotated;
    logic [       INDEX_W-1:0] offset;

    rotated = NUM_ROOT_PORTS'({ports, ports} >> ({1'b0, last} + 1'b1));
    offset  = '0;
    for (int i = NUM_ROOT_PORTS - 1; i >= 0; i--) begin
      if (rotated[i]) offset = INDEX_W'(i);
    end
    return last + 1'b1 + offset;
  endfunction

  // The step ends at its bound whatever the units answer, so that a unit stuck
  // on one port never holds the ports behind it. The count restarts when the
  // valid rises. The message to the host has no bound here because it waits only
  // for the AXI manager.
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    assign expire[s] = s != STAGE_LOG && busy_q[s] &&
        count_q[s] == (raised_q[s] ? BOUND[s] : CONTAIN_BOUND_W'(RAISE_BOUND - 1));
    assign raise[s] = busy_q[s] && !raised_q[s] && done_low[s];
    assign finish[s] = busy_q[s] && ((raised_q[s] && done_high[s]) || expire[s]);
    assign grant[s] = !busy_q[s] && waiting[s] != '0;
    assign pick[s] = next_after(waiting[s], owner_q[s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[s]   <= 1'b0;
        raised_q[s] <= 1'b0;
        owner_q[s]  <= INDEX_W'(NUM_ROOT_PORTS - 1);
        count_q[s]  <= '0;
      end else if (grant[s]) begin
        busy_q[s]   <= 1'b1;
        raised_q[s] <= 1'b0;
        owner_q[s]  <= pick[s];
        count_q[s]  <= '0;
      end else if (finish[s]) begin
        busy_q[s]   <= 1'b0;
        raised_q[s] <= 1'b0;
      end else begin
        if (raise[s]) begin
          raised_q[s] <= 1'b1;
          count_q[s]  <= '0;
        end else if (busy_q[s] && s != STAGE_LOG) begin
          count_q[s] <= count_q[s] + 1'b1;
        end
      end
    end
  end

  // the reassembly of the port is forced once it passes its first bound
  always_ff @(posedge clk) begin
    if (!rst_n || !busy_q[STAGE_REASM] || finish[STAGE_REASM]) force_q <= 1'b0;
    else if (raised_q[STAGE_REASM] && count_q[STAGE_REASM] == CONTAIN_BOUND_W'(REASM_FORCE - 1))
      force_q <= 1'b1;
  end

  // step 5 starts with PORT_CONTAINED and the msi request together
  always_ff @(posedge clk) begin
    if (!rst_n) port_contained <= '0;
    else begin
      port_contained <= '0;
      if (raise[STAGE_LOG]) port_contained[owner_q[STAGE_LOG]] <= 1'b1;
    end
  end

  assign flush_valid  = busy_q[STAGE_FLUSH] && raised_q[STAGE_FLUSH];
  assign flush_port   = PORT_W'(owner_q[STAGE_FLUSH]);
  assign reasm_valid  = busy_q[STAGE_REASM] && raised_q[STAGE_REASM];
  assign reasm_port   = PORT_W'(owner_q[STAGE_REASM]);
  assign reasm_force  = reasm_valid && force_q;
  assign tags_valid   = busy_q[STAGE_TAGS] && raised_q[STAGE_TAGS];
  assign tags_port    = PORT_W'(owner_q[STAGE_TAGS]);
  assign answer_valid = busy_q[STAGE_ANSWER] && raised_q[STAGE_ANSWER];
  assign answer_port  = PORT_W'(owner_q[STAGE_ANSWER]);
  assign msi_req      = busy_q[STAGE_LOG] && raised_q[STAGE_LOG];
  assign msi_port     = PORT_W'(owner_q[STAGE_LOG]);

endmodule
