module wk_host_decode
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input  logic         [    AXI_ADDR_W-1:0]        addr,
    input  logic         [NUM_ROOT_PORTS-1:0][31:20] mem_base,
    input  logic         [NUM_ROOT_PORTS-1:0][31:20] mem_limit,
    input  logic         [NUM_ROOT_PORTS-1:0][63:20] pref_base,
    input  logic         [NUM_ROOT_PORTS-1:0][63:20] pref_limit,
    input  logic         [NUM_ROOT_PORTS-1:0][  7:0] sec_bus,
    input  logic         [NUM_ROOT_PORTS-1:0][  7:0] sub_bus,
    input  logic         [NUM_ROOT_PORTS-1:0]        mem_enable,
    input  logic         [NUM_ROOT_PORTS-1:0]        blocked,
    input  logic         [NUM_ROOT_PORTS-1:0]        ido_req_en,
    output wk_host_dec_t                             dec
);

  localparam int ROOT_PORT_W = $clog2(NUM_ROOT_PORTS);

  logic [NUM_ROOT_PORTS-1:0] mem_hit;
  logic [NUM_ROOT_PORTS-1:0] bus_hit;
  logic                      in_ecam;
  logic                      in_reg;
  logic [               7:0] bus;
  logic [               4:0] device;
  logic [   ROOT_PORT_W-1:0] mem_port;
  logic [   ROOT_PORT_W-1:0] bus_port;

  assign in_ecam = (addr >= ECAM_BASE) && (addr < ECAM_BASE + ECAM_SIZE);
  assign in_reg  = (addr >= REG_BASE) && (addr < REG_BASE + REG_SIZE);
  assign bus     = addr[27:20];
  assign device  = addr[19:15];

  // windows and bus ranges
  always_comb begin
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      mem_hit[port] = mem_enable[port] &&
          (((addr[63:32] == '0) && (addr[31:20] >= mem_base[port]) &&
            (addr[31:20] <= mem_limit[port])) ||
           ((addr[63:20] >= pref_base[port]) && (addr[63:20] <= pref_limit[port])));
      bus_hit[port] = (bus != 8'd0) && (bus >= sec_bus[port]) && (bus <= sub_bus[port]);
    end
  end

  // lowest port wins where windows overlap
  always_comb begin
    mem_port = '0;
    bus_port = '0;
    for (int port = NUM_ROOT_PORTS - 1; port >= 0; port--) begin
      if (mem_hit[port]) mem_port = ROOT_PORT_W'(port);
      if (bus_hit[port]) bus_port = ROOT_PORT_W'(port);
    end
  end

  always_comb begin
    dec = '0;
    if (in_ecam) begin
      if (bus == 8'd0) begin
        dec.target = DEC_LOCAL;
      end else if (|bus_hit) begin
        dec.port    = PORT_W'(bus_port);
        dec.type1   = bus != sec_bus[bus_port];
        dec.blocked = blocked[bus_port];

        // a port forwards type 0 requests to device 0 alone
        dec.target  = (bus == sec_bus[bus_port] && device != 5'd0) ? DEC_CFG_UR : DEC_CFG;
      end else begin
        dec.target = DEC_CFG_NONE;
      end
    end else if (in_reg) begin
      dec.target = DEC_REG;
    end else if (|mem_hit) begin
      dec.target  = DEC_MEM;
      dec.port    = PORT_W'(mem_port);
      dec.blocked = blocked[mem_port];
      dec.ido     = ido_req_en[mem_port];
    end
  end

endmodule
