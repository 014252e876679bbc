module wk_tl_egress_rsv
  import wk_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                  rsv_valid,
    input logic     [PORT_W-1:0] rsv_src,
    // verilator lint_off UNUSEDSIGNAL
    // rsv_valid qualifies the need, its own valid flag is not needed
    input wk_need_t              rsv_need,
    input wk_need_t              rsv_need_second,
    // verilator lint_on UNUSEDSIGNAL

    input  logic              unit_valid,
    input  logic [PORT_W-1:0] unit_src,
    input  logic              unit_drop,
    input  logic              purge_valid,
    input  logic [PORT_W-1:0] purge_src,
    output logic              purge_busy,
    input  logic              clear,

    output logic                          ret_valid,
    output logic      [       PORT_W-1:0] ret_src,
    output logic                          ret_keep,
    output wk_class_e                     ret_cls,
    output logic      [ HDR_CREDIT_W-1:0] ret_hdr,
    output logic      [DATA_CREDIT_W-1:0] ret_data,
    output logic                          overflow,
    output logic                          underflow
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    wk_class_e                cls;
    logic [HDR_CREDIT_W-1:0]  hdr;
    logic [DATA_CREDIT_W-1:0] data;
  } entry_t;

  entry_t [NUM_PORTS-1:0][  DEPTH-1:0] entry_q;
  logic   [NUM_PORTS-1:0][  PTR_W-1:0] write_ptr_q;
  logic   [NUM_PORTS-1:0][  PTR_W-1:0] read_ptr_q;
  logic   [NUM_PORTS-1:0][COUNT_W-1:0] count_q;

  logic                                purge_q;
  logic   [   PORT_W-1:0]              purge_src_q;

  // up to two pushes per grant, one per unit that starts in its cells
  logic                                push;
  logic                                push_first;
  logic                                push_second;
  logic   [          1:0]              push_count;
  logic                                pop;
  logic   [   PORT_W-1:0]              pop_src;
  logic                                pop_keep;
  logic                                pop_empty;
  logic                                push_full;
  logic                                purge_step;
  logic   [NUM_PORTS-1:0]              pushed;
  logic   [NUM_PORTS-1:0]              popped;

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_bad_parameter
    $error("wk_tl_egress_rsv needs a power of two DEPTH");
  end

  assign push_first = rsv_valid && !rsv_need.cont && !clear;
  assign push_second = rsv_valid && rsv_need_second.valid && !rsv_need_second.cont && !clear;
  assign push = push_first || push_second;
  assign push_count = 2'(push_first) + 2'(push_second);
  assign purge_step = purge_q && !unit_valid && (count_q[purge_src_q] != '0);
  assign pop_src = unit_valid ? unit_src : purge_src_q;
  assign pop_keep = unit_valid && !unit_drop;
  assign pop_empty = count_q[pop_src] == '0;
  assign pop = (unit_valid || purge_step) && !pop_empty && !clear;
  assign push_full = (COUNT_W + 1)'(count_q[rsv_src]) + (COUNT_W + 1)'(push_count) -
      (COUNT_W + 1)'(pop && pop_src == rsv_src) > (COUNT_W + 1)'(DEPTH);
  assign purge_busy = purge_q;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pushed[port] = push && !push_full && rsv_src == PORT_W'(port);
      popped[port] = pop && pop_src == PORT_W'(port);
    end
  end

  always_ff @(posedge clk) begin
    if (push_first && !push_full) begin
      entry_q[rsv_src][write_ptr_q[rsv_src]] <= '{
          cls: rsv_need.cls,
          hdr: rsv_need.hdr,
          data: rsv_need.data
      };
    end
    if (push_second && !push_full) begin
      entry_q[rsv_src][write_ptr_q[rsv_src]+PTR_W'(push_first)] <= '{
          cls: rsv_need_second.cls,
          hdr: rsv_need_second.hdr,
          data: rsv_need_second.data
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      purge_q     <= 1'b0;
      purge_src_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (pushed[port]) write_ptr_q[port] <= write_ptr_q[port] + PTR_W'(push_count);
        if (popped[port]) read_ptr_q[port] <= read_ptr_q[port] + 1'b1;
        count_q[port] <= count_q[port] + (pushed[port] ? COUNT_W'(push_count) : '0) -
            COUNT_W'(popped[port]);
      end

      if (purge_valid) begin
        purge_q     <= 1'b1;
        purge_src_q <= purge_src;
      end else if (purge_q && (count_q[purge_src_q] == '0 ||
                               (purge_step && count_q[purge_src_q] == COUNT_W'(1)))) begin
        purge_q <= 1'b0;
      end
    end
  end

  // registered return
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ret_valid <= 1'b0;
      ret_keep  <= 1'b0;
      overflow  <= 1'b0;
      underflow <= 1'b0;
    end else begin
      ret_valid <= pop;
      ret_keep  <= pop_keep;
      overflow  <= push && push_full;
      underflow <= unit_valid && pop_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      ret_src  <= pop_src;
      ret_cls  <= entry_q[pop_src][read_ptr_q[pop_src]].cls;
      ret_hdr  <= entry_q[pop_src][read_ptr_q[pop_src]].hdr;
      ret_data <= entry_q[pop_src][read_ptr_q[pop_src]].data;
    end
  end

endmodule
