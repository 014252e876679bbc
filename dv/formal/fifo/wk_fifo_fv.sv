module wk_fifo_fv #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;

  wk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // reset in the first cycle
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // One pushed entry, chosen by the solver with pick, is followed through the
  // queue with the number of entries ahead of it.
  typedef enum logic [1:0] {
    TRACK_WAIT,
    TRACK_IN,
    TRACK_OUT
  } track_e;

  track_e               track_q;
  logic   [  WIDTH-1:0] track_data_q;
  logic   [COUNT_W-1:0] ahead_q;
  logic   [COUNT_W-1:0] model_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q       <= TRACK_WAIT;
      ahead_q       <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_W'(push) - COUNT_W'(pop);
      if (track_q == TRACK_WAIT && push && pick) begin
        track_q <= TRACK_IN;
        track_data_q <= in_data;
        ahead_q <= model_count_q - COUNT_W'(pop);
      end else if (track_q == TRACK_IN && pop) begin
        if (ahead_q == '0) track_q <= TRACK_OUT;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      a_count : assert (count == model_count_q);
      a_no_overflow : assert (count <= COUNT_W'(DEPTH));
      a_ready : assert (in_ready == (count != COUNT_W'(DEPTH)));
      a_valid : assert (out_valid == (count != '0));
      a_order : assert (!(track_q == TRACK_IN && ahead_q == '0 && pop) || out_data == track_data_q);
      a_held : assert (!(track_q == TRACK_IN) || ahead_q < count);
    end
  end

endmodule
