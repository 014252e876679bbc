interface wk_cell_if;
  import wk_pkg::*;

  logic                   cell_valid;
  logic                   valid;
  logic    [  BEAT_W-1:0] data;
  logic                   sop;
  logic                   eop;
  logic    [NBYTES_W-1:0] nbytes;
  wk_mps_e                split;
  logic                   uerr;
  logic                   kill;
  logic    [  PORT_W-1:0] src_port;

  modport src(output cell_valid, valid, data, sop, eop, nbytes, split, uerr, kill, src_port);
  modport dst(input cell_valid, valid, data, sop, eop, nbytes, split, uerr, kill, src_port);
endinterface
