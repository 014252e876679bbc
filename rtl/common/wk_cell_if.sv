interface wk_cell_if;
  import wk_pkg::*;

  // both lanes carry cells of one grant, lane 0 the first
  logic    [XBAR_LANES-1:0]               cell_valid;
  logic    [XBAR_LANES-1:0]               valid;
  logic    [XBAR_LANES-1:0][  BEAT_W-1:0] data;
  logic    [XBAR_LANES-1:0]               sop;
  logic    [XBAR_LANES-1:0]               eop;
  logic    [XBAR_LANES-1:0][NBYTES_W-1:0] nbytes;
  wk_mps_e [XBAR_LANES-1:0]               split;
  logic    [XBAR_LANES-1:0]               uerr;
  logic    [XBAR_LANES-1:0]               kill;
  logic    [    PORT_W-1:0]               src_port;

  modport src(output cell_valid, valid, data, sop, eop, nbytes, split, uerr, kill, src_port);
  modport dst(input cell_valid, valid, data, sop, eop, nbytes, split, uerr, kill, src_port);
endinterface
