interface wk_scrub_if;
  import wk_pkg::*;

  localparam int ADDR_W = 9;

  logic              req;
  logic              ack;
  logic [ADDR_W-1:0] addr;
  logic              sbe;
  logic              dbe;
  logic              rd_sbe;
  logic              rd_dbe;
  logic              init_done;

  modport scrubber(output req, input ack, addr, sbe, dbe, rd_sbe, rd_dbe);
  modport ram(input req, output ack, addr, sbe, dbe, rd_sbe, rd_dbe, init_done);
endinterface
