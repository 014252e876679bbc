module wk_tmr_reg_chk #(
    parameter int               WIDTH       = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             we,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q,
    input logic             disagree,
    input logic [WIDTH-1:0] copy_a,
    input logic [WIDTH-1:0] copy_b,
    input logic [WIDTH-1:0] copy_c
);

  logic [WIDTH-1:0] majority;

  assign majority = (copy_a == copy_b || copy_a == copy_c) ? copy_a : copy_b;

  a_reset_value :
  assert property (@(posedge clk) !rst_n |=> q == RESET_VALUE && !disagree)
  else $error("wk_tmr_reg: reset value not loaded");

  a_vote :
  assert property (@(posedge clk) q == ((copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c)))
  else $error("wk_tmr_reg: q is not the majority of the copies");

  a_disagree :
  assert property (@(posedge clk) disagree == (copy_a != copy_b || copy_b != copy_c))
  else $error("wk_tmr_reg: disagree does not match the copies");

  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) we |=> q == $past(d))
  else $error("wk_tmr_reg: write not taken");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !we |=> q == $past(q))
  else $error("wk_tmr_reg: value changed without a write");

  // one upset copy is outvoted, now and in the value that is written back
  a_outvoted :
  assert property (@(posedge clk)
      (copy_a == copy_b || copy_b == copy_c || copy_a == copy_c) |-> q == majority)
  else $error("wk_tmr_reg: one upset copy changed the voted value");

  a_next :
  assert property (@(posedge clk)
      rst_n && (copy_a == copy_b || copy_b == copy_c || copy_a == copy_c) |=>
      q == ($past(
      we
  ) ? $past(
      d
  ) : $past(
      majority
  )))
  else $error("wk_tmr_reg: next value is neither the write nor the majority");

  // holds for one upset at a time, the fault model of the block
  a_resync :
  assert property (@(posedge clk) disable iff (!rst_n)
      disagree |=> copy_a == copy_b && copy_b == copy_c)
  else $error("wk_tmr_reg: copies not resynchronized");

endmodule
