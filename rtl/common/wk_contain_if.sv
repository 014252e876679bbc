interface wk_contain_if;
  import wk_pkg::*;

  // port state, voted, with blocked closing output p and held closing input p
  logic [NUM_ROOT_PORTS-1:0] contained;
  logic [     NUM_PORTS-1:0] blocked;
  logic [     NUM_PORTS-1:0] held;

  // flush of one port, one step at a time
  logic                      flush_valid;
  logic [        PORT_W-1:0] flush_port;
  logic [     NUM_PORTS-1:0] flush_done;

  logic                      reasm_valid;
  logic [        PORT_W-1:0] reasm_port;
  logic                      reasm_force;
  logic [     NUM_PORTS-1:0] reasm_done;

  logic                      tags_valid;
  logic [        PORT_W-1:0] tags_port;
  logic                      tags_done;

  logic                      answer_valid;
  logic [        PORT_W-1:0] answer_port;
  logic [NUM_ROOT_PORTS-1:0] answer_done;

  // discard counts reported by the units
  logic [     NUM_PORTS-1:0] discard_pulse;

  modport ctrl(
      output contained, blocked, held, flush_valid, flush_port, reasm_valid, reasm_port,
      reasm_force, tags_valid, tags_port, answer_valid, answer_port,
      input flush_done, reasm_done, tags_done, answer_done, discard_pulse
  );
  modport unit(
      input contained, blocked, held, flush_valid, flush_port, reasm_valid, reasm_port,
      reasm_force, tags_valid, tags_port, answer_valid, answer_port,
      output flush_done, reasm_done, tags_done, answer_done, discard_pulse
  );
endinterface
