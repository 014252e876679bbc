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
  logic [ADDR_W-1:0] rd_addr;

  modport scrubber(output req, input ack, addr, sbe, dbe, rd_sbe, rd_dbe, rd_addr);
  modport ram(input req, output ack, addr, sbe, dbe, rd_sbe, rd_dbe, rd_addr, init_done);
endinterface
