module wk_contain_chk
  import wk_pkg::*;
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
    input logic [NUM_ROOT_PORTS-1:0] flushing
);

  // one step of one port at a time
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {flush_valid, reasm_valid, tags_valid, answer_valid, msi_req}
  ))
  else $error("wk_contain: two steps at once");

  // each valid rises with its done bits low and is held until all are high
  a_flush_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(flush_valid) |-> flush_done == '0)
  else $error("wk_contain: flush raised while done bits are high");

  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !(&flush_done) |=> flush_valid && $stable(
      flush_port
  ))
  else $error("wk_contain: flush dropped or moved before every input was done");

  a_reasm_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(reasm_valid) |-> reasm_done == '0)
  else $error("wk_contain: reassembly step raised while done bits are high");

  a_reasm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      reasm_valid && !(&reasm_done) |=> reasm_valid && $stable(
      reasm_port
  ))
  else $error("wk_contain: reassembly step dropped or moved before every output was done");

  a_tags_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tags_valid) |-> !tags_done)
  else $error("wk_contain: tags step raised while done is high");

  a_tags_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_valid && !tags_done |=> tags_valid && $stable(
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
      answer_valid && !answer_done[answer_port[2:0]] |=> answer_valid && $stable(
      answer_port
  ))
  else $error("wk_contain: answer step dropped or moved before done");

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

  a_host_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !blocked[HOST_PORT] && !held[HOST_PORT])
  else $error("wk_contain: host port blocked");

  a_reset :
  assert property (@(posedge clk) !rst_n |=> contained == '0 && !flush_valid && !reasm_valid && !tags_valid && !answer_valid && !msi_req)
  else $error("wk_contain: state after reset");

endmodule
