module wk_contain_seq
  import wk_pkg::*;
  import wk_reg_pkg::*;
(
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
    output logic             [NUM_ROOT_PORTS-1:0]               contained,
    output logic             [NUM_ROOT_PORTS-1:0]               disagree,
    output logic             [NUM_ROOT_PORTS-1:0]               seq_active,
    output wk_contain_step_e [NUM_ROOT_PORTS-1:0]               step,
    output logic             [NUM_ROOT_PORTS-1:0][REASON_W-1:0] reason,
    output logic             [NUM_ROOT_PORTS-1:0]               flushing,
    output logic             [NUM_ROOT_PORTS-1:0]               held,
    output logic             [NUM_ROOT_PORTS-1:0]               port_contained,

    // flush handshakes
    output logic                      flush_valid,
    output logic [        PORT_W-1:0] flush_port,
    input  logic [     NUM_PORTS-1:0] flush_done,
    output logic                      reasm_valid,
    output logic [        PORT_W-1:0] reasm_port,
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
  localparam int SETTLE_W = 6;

  logic                                  active_q;
  logic             [       INDEX_W-1:0] current_q;
  wk_contain_step_e                      step_q;
  logic                                  raised_q;
  logic                                  msi_req_q;
  logic             [NUM_ROOT_PORTS-1:0] pending_q;
  logic             [NUM_ROOT_PORTS-1:0] notify_q;
  logic             [NUM_ROOT_PORTS-1:0] link_up_q;
  logic             [NUM_ROOT_PORTS-1:0] hot_reset_q;
  logic             [     NUM_PORTS-1:0] flush_done_q;
  logic             [     NUM_PORTS-1:0] reasm_done_q;
  logic                                  tags_done_q;
  logic             [NUM_ROOT_PORTS-1:0] answer_done_q;
  logic             [      SETTLE_W-1:0] settle_q;

  logic             [NUM_ROOT_PORTS-1:0] here;
  logic             [NUM_ROOT_PORTS-1:0] release_ok;
  logic             [NUM_ROOT_PORTS-1:0] start;
  logic             [NUM_ROOT_PORTS-1:0] port_reset;
  logic             [NUM_ROOT_PORTS-1:0] queue;
  logic             [NUM_ROOT_PORTS-1:0] take;
  logic             [NUM_ROOT_PORTS-1:0] notify_end;
  logic             [       INDEX_W-1:0] pick;
  logic                                  step_done;

  // per port
  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    assign here[p] = active_q && current_q == INDEX_W'(p);
    assign seq_active[p] = pending_q[p] || notify_q[p] || here[p];
    assign flushing[p] = pending_q[p] || (here[p] && step_q != CONTAIN_LOG);
    assign held[p] = pending_q[p] || (here[p] && step_q == CONTAIN_FLUSH);

    // a release and a new error in one cycle leave the port contained again
    assign release_ok[p] = release_port[p] && contained[p] && !seq_active[p];
    assign start[p] = (contain_req[p] || trigger[p]) && (!contained[p] || release_ok[p]);
    assign port_reset[p] = ((link_up_q[p] && !link_up[p]) || (hot_reset[p] && !hot_reset_q[p])) &&
        !contained[p];
    assign queue[p] = (start[p] || port_reset[p]) && !pending_q[p] && !here[p];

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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q[p] <= 1'b0;
        notify_q[p]  <= 1'b0;
        reason[p]    <= '0;
      end else begin
        pending_q[p] <= (pending_q[p] && !take[p]) || queue[p];
        notify_q[p]  <= (notify_q[p] && !notify_end[p]) || start[p];
        if (start[p]) reason[p] <= contain_req[p] ? contain_reason[p] : REASON_TRIGGER;
      end
    end

    always_comb begin
      if (here[p]) step[p] = step_q;
      else if (contained[p] && (pending_q[p] || notify_q[p])) step[p] = CONTAIN_STOP;
      else if (contained[p]) step[p] = CONTAIN_HELD;
      else step[p] = CONTAIN_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q    <= '0;
      hot_reset_q  <= '0;
      flush_done_q <= '0;
      reasm_done_q <= '0;
      tags_done_q  <= 1'b0;
      answer_done_q <= '0;
    end else begin
      link_up_q    <= link_up;
      hot_reset_q  <= hot_reset;
      flush_done_q <= flush_done;
      reasm_done_q <= reasm_done;
      tags_done_q  <= tags_done;
      answer_done_q <= answer_done;
    end
  end

  // Grants issued before the port was blocked may still be crossing toward it.
  // Their units must be reassembled before output p is dropped and its ledger
  // cleared, and their requests must reach the table before the answers, so
  // the reassembly step waits out the scheduler and crossbar pipeline from the
  // sequence start.
  always_ff @(posedge clk) begin
    if (!rst_n || !active_q) settle_q <= '0;
    else if (settle_q != '1) settle_q <= settle_q + 1'b1;
  end

  // lowest waiting port first
  always_comb begin
    pick = '0;
    for (int p = NUM_ROOT_PORTS - 1; p >= 0; p--) begin
      if (pending_q[p]) pick = INDEX_W'(p);
    end
  end

  assign take = (!active_q && pending_q != '0) ? NUM_ROOT_PORTS'(1) << pick : '0;
  assign notify_end = (active_q && step_q == CONTAIN_LOG && msi_req_q && msi_done) ?
      NUM_ROOT_PORTS'(1) << current_q : '0;

  // each step raises its valid once its done bits are low and holds it until all are high
  always_comb begin
    step_done = 1'b0;
    unique case (step_q)
      CONTAIN_FLUSH: step_done = raised_q ? &flush_done_q : flush_done_q == '0;
      CONTAIN_REASM: begin
        step_done = raised_q ? &reasm_done_q : reasm_done_q == '0 && settle_q == '1;
      end
      CONTAIN_TAGS: step_done = raised_q ? tags_done_q : !tags_done_q;
      CONTAIN_ANSWER: begin
        step_done = raised_q ? answer_done_q[current_q] : !answer_done_q[current_q];
      end
      default: step_done = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      current_q      <= '0;
      step_q         <= CONTAIN_IDLE;
      raised_q       <= 1'b0;
      msi_req_q      <= 1'b0;
      port_contained <= '0;
    end else begin
      port_contained <= '0;
      if (!active_q) begin
        if (pending_q != '0) begin
          active_q  <= 1'b1;
          current_q <= pick;
          step_q    <= CONTAIN_FLUSH;
          raised_q  <= 1'b0;
        end
      end else begin
        unique case (step_q)
          CONTAIN_FLUSH, CONTAIN_REASM: begin
            if (step_done) begin
              raised_q <= !raised_q;
              if (raised_q) step_q <= (step_q == CONTAIN_FLUSH) ? CONTAIN_REASM : CONTAIN_TAGS;
            end
          end
          CONTAIN_TAGS: begin
            if (step_done) begin
              raised_q <= !raised_q;
              if (raised_q) step_q <= CONTAIN_ANSWER;
            end
          end
          CONTAIN_ANSWER: begin
            if (step_done) begin
              raised_q <= !raised_q;
              if (raised_q) begin
                if (notify_q[current_q] || start[current_q]) begin
                  step_q <= CONTAIN_LOG;
                end else begin
                  step_q   <= CONTAIN_IDLE;
                  active_q <= 1'b0;
                end
              end
            end
          end
          // The discard counters lag the units by three cycles, and the steps
          // after the last discard take longer than that, so they are final here.
          CONTAIN_LOG: begin
            if (!msi_req_q) begin
              msi_req_q                 <= 1'b1;
              port_contained[current_q] <= 1'b1;
            end else if (msi_done) begin
              msi_req_q <= 1'b0;
              step_q    <= CONTAIN_IDLE;
              active_q  <= 1'b0;
            end
          end
          default: begin
            step_q   <= CONTAIN_IDLE;
            active_q <= 1'b0;
          end
        endcase
      end
    end
  end

  assign flush_valid  = active_q && step_q == CONTAIN_FLUSH && raised_q;
  assign reasm_valid  = active_q && step_q == CONTAIN_REASM && raised_q;
  assign tags_valid   = active_q && step_q == CONTAIN_TAGS && raised_q;
  assign answer_valid = active_q && step_q == CONTAIN_ANSWER && raised_q;
  assign answer_port  = PORT_W'(current_q);
  assign flush_port   = PORT_W'(current_q);
  assign reasm_port   = PORT_W'(current_q);
  assign tags_port    = PORT_W'(current_q);
  assign msi_req      = msi_req_q;
  assign msi_port     = PORT_W'(current_q);

endmodule
