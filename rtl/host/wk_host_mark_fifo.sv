module wk_host_mark_fifo
  import wk_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ WIDTH-1:0] in_data,
    input  logic [PORT_W-1:0] in_port,
    input  logic              in_mark,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic             out_mark,

    // inputs that close in this cycle mark every entry of theirs
    input logic [NUM_PORTS-1:0] epoch_event
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [  DEPTH-1:0][ WIDTH-1:0] data_q;
  logic [  DEPTH-1:0][PORT_W-1:0] port_q;
  logic [  DEPTH-1:0]             mark_q;
  logic [  PTR_W-1:0]             head_q;
  logic [  PTR_W-1:0]             tail_q;
  logic [COUNT_W-1:0]             count_q;
  logic                           push;
  logic                           pop;

  if (DEPTH < 2) begin : g_bad_parameter
    $error("wk_host_mark_fifo needs DEPTH of 2 or more");
  end

  assign in_ready  = rst_n && count_q != COUNT_W'(DEPTH);
  assign out_valid = rst_n && count_q != '0;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = data_q[head_q];
  assign out_mark  = mark_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= (tail_q == PTR_W'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
      if (pop) head_q <= (head_q == PTR_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      data_q[tail_q] <= in_data;
      port_q[tail_q] <= in_port;
    end
  end

  // an empty entry may be marked too, because it is written before it is read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && tail_q == PTR_W'(entry)) mark_q[entry] <= in_mark;
        else if (port_q[entry] < PORT_W'(NUM_PORTS) && epoch_event[port_q[entry]]) begin
          mark_q[entry] <= 1'b1;
        end
      end
    end
  end

endmodule
