module wk_tmr_reg_fv #(
    parameter int               WIDTH       = 3,
    parameter logic [WIDTH-1:0] RESET_VALUE = 3'b101
) (
    input logic             clk,
    input logic             rst_n,
    input logic             we,
    input logic [WIDTH-1:0] d
);

  logic [WIDTH-1:0] q;
  logic             disagree;

  wk_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (d),
      .q       (q),
      .disagree(disagree)
  );

  // The copies start from any state in which at most one of them differs,
  // which is a reachable value with one upset already in it. Later states
  // then cover an upset in any cycle.
  logic             first = 1'b1;
  logic [WIDTH-1:0] copy_a;
  logic [WIDTH-1:0] copy_b;
  logic [WIDTH-1:0] copy_c;
  logic [WIDTH-1:0] majority;

  assign copy_a   = u_dut.copy_a;
  assign copy_b   = u_dut.copy_b;
  assign copy_c   = u_dut.copy_c;
  assign majority = (copy_a == copy_b || copy_a == copy_c) ? copy_a : copy_b;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (copy_a == copy_b || copy_b == copy_c || copy_a == copy_c);
  end

  // properties
  always_comb begin
    a_outvoted : assert (q == majority);
    a_disagree : assert (disagree == (copy_a != copy_b || copy_b != copy_c));
  end

  always_ff @(posedge clk) begin
    if (!first) begin
      a_resync : assert (copy_a == copy_b && copy_b == copy_c);
      a_reset : assert ($past(rst_n) || q == RESET_VALUE);
      a_next : assert (!$past(rst_n) || q == ($past(we) ? $past(d) : $past(majority)));
    end
  end

endmodule
