module wk_xbar
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_xbar_cfg_if.xbar cfg,
    wk_cell_if.dst      in [NUM_PORTS],
    wk_cell_if.src      out[NUM_PORTS]
);

  // sideband of both lanes of a port
  typedef struct packed {
    logic [XBAR_LANES-1:0]               cell_valid;
    logic [XBAR_LANES-1:0]               valid;
    logic [XBAR_LANES-1:0]               sop;
    logic [XBAR_LANES-1:0]               eop;
    logic [XBAR_LANES-1:0][NBYTES_W-1:0] nbytes;
    wk_mps_e [XBAR_LANES-1:0]            split;
    logic [XBAR_LANES-1:0]               uerr;
    logic [XBAR_LANES-1:0]               kill;
    logic [PORT_W-1:0]                   src_port;
  } side_t;

  localparam int COUNT_W = $clog2(CELL_BEATS);

  side_t [NUM_PORTS-1:0]                             in_side;
  logic  [NUM_PORTS-1:0][XBAR_LANES-1:0][BEAT_W-1:0] in_data;
  side_t [NUM_PORTS-1:0]                             out_side_q;
  logic  [NUM_PORTS-1:0][XBAR_LANES-1:0][BEAT_W-1:0] out_data_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign in_side[port] = '{
            cell_valid: in[port].cell_valid,
            valid: in[port].valid,
            sop: in[port].sop,
            eop: in[port].eop,
            nbytes: in[port].nbytes,
            split: in[port].split,
            uerr: in[port].uerr,
            kill: in[port].kill,
            src_port: in[port].src_port
        };
    assign in_data[port] = in[port].data;

    assign out[port].cell_valid = out_side_q[port].cell_valid;
    assign out[port].valid = out_side_q[port].valid;
    assign out[port].sop = out_side_q[port].sop;
    assign out[port].eop = out_side_q[port].eop;
    assign out[port].nbytes = out_side_q[port].nbytes;
    assign out[port].split = out_side_q[port].split;
    assign out[port].uerr = out_side_q[port].uerr;
    assign out[port].kill = out_side_q[port].kill;
    assign out[port].src_port = out_side_q[port].src_port;
    assign out[port].data = out_data_q[port];
  end

  // select delay line
  logic [XBAR_SEL_DELAY-1:0][NUM_PORTS-1:0]             delay_valid_q;
  logic [XBAR_SEL_DELAY-1:0][NUM_PORTS-1:0][PORT_W-1:0] delay_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      delay_src_q   <= '0;
    end else begin
      delay_valid_q[0] <= cfg.sel_valid;
      delay_src_q[0]   <= cfg.sel_src;
      for (int stage = 1; stage < XBAR_SEL_DELAY; stage++) begin
        delay_valid_q[stage] <= delay_valid_q[stage-1];
        delay_src_q[stage]   <= delay_src_q[stage-1];
      end
    end
  end

  // hold the selection for the rest of the cell
  logic [NUM_PORTS-1:0][COUNT_W-1:0] hold_left_q;
  logic [NUM_PORTS-1:0][ PORT_W-1:0] hold_src_q;
  logic [NUM_PORTS-1:0]              active;
  logic [NUM_PORTS-1:0][ PORT_W-1:0] source;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      active[port] = delay_valid_q[XBAR_SEL_DELAY-1][port] || (hold_left_q[port] != '0);
      source[port] = delay_valid_q[XBAR_SEL_DELAY-1][port] ?
          delay_src_q[XBAR_SEL_DELAY-1][port] : hold_src_q[port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_left_q <= '0;
      hold_src_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (delay_valid_q[XBAR_SEL_DELAY-1][port]) begin
          hold_left_q[port] <= COUNT_W'(CELL_BEATS - 1);
          hold_src_q[port]  <= delay_src_q[XBAR_SEL_DELAY-1][port];
        end else if (hold_left_q[port] != '0) begin
          hold_left_q[port] <= hold_left_q[port] - 1'b1;
        end
      end
    end
  end

  // switch and register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_side_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        out_side_q[port] <= active[port] ? in_side[source[port]] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active[port]) out_data_q[port] <= in_data[source[port]];
    end
  end

endmodule
