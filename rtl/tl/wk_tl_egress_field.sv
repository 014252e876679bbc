module wk_tl_egress_field #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic link_down,
    input logic link_active,
    input logic clear,

    input logic             lim_valid,
    input logic [WIDTH-1:0] lim_value,
    input logic             lim_inf,

    input logic             rsv_valid,
    input logic [WIDTH-1:0] rsv_amount,

    input logic             ret_valid,
    input logic             ret_keep,
    input logic [WIDTH-1:0] ret_amount,

    // credits of a consumed tlp that was never sent
    input logic             refund_valid,
    input logic [WIDTH-1:0] refund_amount,

    output logic             infinite,
    output logic [WIDTH-1:0] avail,
    output logic             fc_error
);

  localparam logic [WIDTH-1:0] HALF = WIDTH'(1) << (WIDTH - 1);

  // spec counters, modulo 2^WIDTH
  logic        [WIDTH-1:0] limit_q;
  logic        [WIDTH-1:0] consumed_q;

  // outstanding reservations and what is left, kept equal to limit - consumed - reserved
  logic        [  WIDTH:0] reserved_q;
  logic signed [  WIDTH:0] avail_q;

  // newest limit not yet applied, then its increase waiting for a slot
  logic                    hold_q;
  logic        [WIDTH-1:0] hold_value_q;
  logic                    increase_valid_q;
  logic        [WIDTH-1:0] increase_q;

  logic        [WIDTH-1:0] headroom;
  logic        [WIDTH-1:0] increase;
  logic                    take_hold;
  logic                    legal;
  logic                    apply_increase;
  logic        [  WIDTH:0] rsv_term;
  logic        [  WIDTH:0] ret_term;
  logic        [  WIDTH:0] gain_term;
  logic        [  WIDTH:0] increase_term;
  logic        [  WIDTH:0] refund_term;
  logic                    consume;
  logic                    give_back;

  // an update that would leave more than half the counter range outstanding is a
  // flow control protocol error and is ignored
  assign take_hold = hold_q && !increase_valid_q && !infinite;
  assign headroom = hold_value_q - consumed_q;
  assign increase = hold_value_q - limit_q;
  assign legal = headroom <= HALF;

  // While the link is down a completed unit is given back like a dropped one, because the
  // port's flush drops it before the link returns, and no refund applies to the cleared counters.
  assign consume = ret_valid && ret_keep && link_active;
  assign give_back = ret_valid && !consume;

  assign rsv_term = rsv_valid ? {1'b0, rsv_amount} : '0;
  assign ret_term = ret_valid ? {1'b0, ret_amount} : '0;
  assign apply_increase = increase_valid_q && !give_back;
  assign increase_term = apply_increase ? {1'b0, increase_q} : '0;
  assign gain_term = give_back ? {1'b0, ret_amount} : increase_term;
  assign refund_term = (refund_valid && link_active) ? {1'b0, refund_amount} : '0;

  assign avail = (avail_q < 0) ? '0 : avail_q[WIDTH-1:0];

  // limit path
  always_ff @(posedge clk) begin
    if (!rst_n || link_down) begin
      limit_q          <= '0;
      hold_q           <= 1'b0;
      hold_value_q     <= '0;
      increase_valid_q <= 1'b0;
      increase_q       <= '0;
      infinite         <= 1'b0;
      fc_error         <= 1'b0;
    end else begin
      fc_error <= take_hold && !legal;

      if (lim_valid) begin
        hold_q       <= !lim_inf && !infinite;
        hold_value_q <= lim_value;
        if (lim_inf) infinite <= 1'b1;
      end else if (take_hold) begin
        hold_q <= 1'b0;
      end

      if (take_hold && legal) begin
        limit_q          <= hold_value_q;
        increase_q       <= increase;
        increase_valid_q <= 1'b1;
      end else if (apply_increase) begin
        increase_valid_q <= 1'b0;
      end
    end
  end

  // reservations and returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consumed_q <= '0;
      reserved_q <= '0;
      avail_q    <= '0;
    end else if (link_down) begin
      consumed_q <= '0;
      reserved_q <= reserved_q + rsv_term - ret_term;
      avail_q    <= $signed(ret_term) - $signed(reserved_q) - $signed(rsv_term);
    end else if (clear) begin
      consumed_q <= consumed_q - refund_term[WIDTH-1:0];
      reserved_q <= '0;
      avail_q    <= avail_q + $signed(reserved_q) + $signed(increase_term) + $signed(refund_term);
    end else begin
      reserved_q <= reserved_q + rsv_term - ret_term;
      avail_q <= avail_q - $signed(rsv_term) + $signed(gain_term) + $signed(refund_term);
      consumed_q <= consumed_q + (consume ? ret_amount : '0) - refund_term[WIDTH-1:0];
    end
  end

endmodule
