module wk_contain_chk
  import wk_pkg::*;
  import wk_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_ROOT_PORTS-1:0] contained,
    input logic [     NUM_PORTS-1:0] blocked,
    input logic [     NUM_PORTS-1:0] held,

    input logic                      flush_valid,
    input logic [        PORT_W-1:0] flush_port,
    input logic [     NUM_PORTS-1:0] flush_done,
    input logic                      reasm_valid,
    input logic [        PORT_W-1:0] reasm_port,
    input logic                      reasm_force,
    input logic [     NUM_PORTS-1:0] reasm_done,
    input logic                      tags_valid,
    input logic [        PORT_W-1:0] tags_port,
    input logic                      tags_done,
    input logic                      answer_valid,
    input logic [        PORT_W-1:0] answer_port,
    input logic [NUM_ROOT_PORTS-1:0] answer_done,

    input logic              msi_req,
    input logic [PORT_W-1:0] msi_port,
    input logic              msi_done,

    input logic [NUM_ROOT_PORTS-1:0] seq_active,
    input logic [NUM_ROOT_PORTS-1:0] flushing,

    input logic [NUM_ROOT_PORTS-1:0]                                     dl_active,
    input logic [NUM_ROOT_PORTS-1:0][NUM_DISCARD_KINDS-1:0][COUNT_W-1:0] count,
    input logic [NUM_ROOT_PORTS-1:0][NUM_DISCARD_KINDS-1:0]              count_clear
);

  localparam int RUN_W = CONTAIN_BOUND_W + 4;

  // a whole sequence, waiting for up to seven other ports at every step
  localparam int SEQUENCE_BOUND = NUM_ROOT_PORTS *
      (CONTAIN_FLUSH_BOUND + CONTAIN_REASM_BOUND + CONTAIN_TAGS_BOUND + CONTAIN_ANSWER_BOUND +
       4 * (CONTAIN_RAISE_BOUND + 2));

  // cycles each valid has been high, and each port flushing
  logic [RUN_W-1:0] flush_run;
  logic [RUN_W-1:0] reasm_run;
  logic [RUN_W-1:0] tags_run;
  logic [RUN_W-1:0] answer_run;
  logic [NUM_ROOT_PORTS-1:0][RUN_W-1:0] sequence_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_run    <= '0;
      reasm_run    <= '0;
      tags_run     <= '0;
      answer_run   <= '0;
      sequence_run <= '0;
    end else begin
      flush_run  <= flush_valid ? flush_run + 1'b1 : '0;
      reasm_run  <= reasm_valid ? reasm_run + 1'b1 : '0;
      tags_run   <= tags_valid ? tags_run + 1'b1 : '0;
      answer_run <= answer_valid ? answer_run + 1'b1 : '0;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        sequence_run[p] <= flushing[p] ? sequence_run[p] + 1'b1 : '0;
      end
    end
  end

  // every step ends within its bound, whatever the units answer
  a_flush_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> flush_run < RUN_W'(CONTAIN_FLUSH_BOUND))
  else $error("wk_contain: flush step past its bound");

  a_reasm_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reasm_valid |-> reasm_run < RUN_W'(CONTAIN_REASM_BOUND))
  else $error("wk_contain: reassembly step past its bound");

  a_tags_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_valid |-> tags_run < RUN_W'(CONTAIN_TAGS_BOUND))
  else $error("wk_contain: tags step past its bound");

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid |-> answer_run < RUN_W'(CONTAIN_ANSWER_BOUND))
  else $error("wk_contain: answer step past its bound");

  // every started sequence ends steps 2 to 4 within its bound
  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_sequence
    a_sequence_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        flushing[p] |-> sequence_run[p] < RUN_W'(SEQUENCE_BOUND))
    else $error("wk_contain: sequence of port %0d past its bound", p);
  end

  a_force_valid :
  assert property (@(posedge clk) disable iff (!rst_n) reasm_force |-> reasm_valid)
  else $error("wk_contain: reassembly forced outside its step");

  a_force_late :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      reasm_force
  ) |-> reasm_run == RUN_W'(CONTAIN_REASM_FORCE))
  else $error("wk_contain: reassembly forced before its first bound");

  // each valid rises with its done bits low and, short of its bound, is held until all are high
  a_flush_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(flush_valid) |-> flush_done == '0)
  else $error("wk_contain: flush raised while done bits are high");

  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !(&flush_done) && flush_run < RUN_W'(CONTAIN_FLUSH_BOUND - 1) |=>
      flush_valid && $stable(
      flush_port
  ))
  else $error("wk_contain: flush dropped or moved before every input was done");

  a_reasm_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(reasm_valid) |-> reasm_done == '0)
  else $error("wk_contain: reassembly step raised while done bits are high");

  a_reasm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      reasm_valid && !(&reasm_done) && reasm_run < RUN_W'(CONTAIN_REASM_BOUND - 1) |=>
      reasm_valid && $stable(
      reasm_port
  ))
  else $error("wk_contain: reassembly step dropped or moved before every output was done");

  a_tags_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tags_valid) |-> !tags_done)
  else $error("wk_contain: tags step raised while done is high");

  a_tags_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_valid && !tags_done && tags_run < RUN_W'(CONTAIN_TAGS_BOUND - 1) |=>
      tags_valid && $stable(
      tags_port
  ))
  else $error("wk_contain: tags step dropped or moved before done");

  a_answer_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      answer_valid
  ) |-> !answer_done[answer_port[2:0]])
  else $error("wk_contain: answer step raised while done is high");

  a_answer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid && !answer_done[answer_port[2:0]] &&
      answer_run < RUN_W'(CONTAIN_ANSWER_BOUND - 1) |=> answer_valid && $stable(
      answer_port
  ))
  else $error("wk_contain: answer step dropped or moved before done");

  // steps of different ports may run together, never two steps of one port
  logic [4:0]             step_valid;
  logic [4:0][PORT_W-1:0] step_port;
  logic                   clash;

  assign step_valid = {msi_req, answer_valid, tags_valid, reasm_valid, flush_valid};
  assign step_port  = {msi_port, answer_port, tags_port, reasm_port, flush_port};

  always_comb begin
    clash = 1'b0;
    for (int a = 0; a < 5; a++) begin
      for (int b = a + 1; b < 5; b++) begin
        if (step_valid[a] && step_valid[b] && step_port[a] == step_port[b]) clash = 1'b1;
      end
    end
  end

  a_one_step_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) !clash)
  else $error("wk_contain: two steps of one port at once");

  a_msi_hold :
  assert property (@(posedge clk) disable iff (!rst_n) msi_req && !msi_done |=> msi_req && $stable(
      msi_port
  ))
  else $error("wk_contain: msi request dropped before done");

  a_root_ports_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid |-> flush_port < NUM_ROOT_PORTS) and (tags_valid |-> tags_port < NUM_ROOT_PORTS))
  else $error("wk_contain: flush of a port that is not a root port");

  // a step runs only for a port whose sequence is active and flushing
  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    a_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        (flush_valid && flush_port == PORT_W'(p)) |-> seq_active[p] && flushing[p])
    else $error("wk_contain: flush of a port with no active sequence");

    a_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) contained[p] || flushing[p] |-> blocked[p])
    else $error("wk_contain: contained or flushing port not blocked");

    // input p stays closed until its own flush step has ended
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (flush_valid && flush_port == PORT_W'(p)) |-> held[p])
    else $error("wk_contain: input of a port open during its flush");

    a_held_flushing :
    assert property (@(posedge clk) disable iff (!rst_n) held[p] |-> flushing[p])
    else $error("wk_contain: input held outside a flush");
  end

  // A sequence ends with the link-down drop counted, so DISCARD_REPLAY stays
  // put until the port leaves DL_Inactive, apart from a clear.
  logic [NUM_ROOT_PORTS-1:0] seq_active_q;
  logic [NUM_ROOT_PORTS-1:0] replay_final;
  logic [NUM_ROOT_PORTS-1:0] replay_final_q;

  assign replay_final = (replay_final_q | (seq_active_q & ~seq_active)) & ~dl_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active_q   <= '0;
      replay_final_q <= '0;
    end else begin
      seq_active_q   <= seq_active;
      replay_final_q <= replay_final & ~seq_active;
    end
  end

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_replay
    a_replay_final :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_final[p] && !count_clear[p][DISCARD_REPLAY] |=> $stable(
        count[p][DISCARD_REPLAY]
    ))
    else $error("wk_contain: DISCARD_REPLAY of port %0d changed after its sequence ended", p);
  end

  a_host_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !blocked[HOST_PORT] && !held[HOST_PORT])
  else $error("wk_contain: host port blocked");

  a_reset :
  assert property (@(posedge clk) !rst_n |=> contained == '0 && !flush_valid && !reasm_valid && !tags_valid && !answer_valid && !msi_req)
  else $error("wk_contain: state after reset");

endmodule
