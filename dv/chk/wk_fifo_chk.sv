module wk_fifo_chk #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // reference queue
  logic [WIDTH-1:0] model_q     [$];
  logic [WIDTH-1:0] model_head;
  logic             model_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop && model_q.size() != 0) void'(model_q.pop_front());
      if (push) model_q.push_back(in_data);
    end
  end

  always_comb begin
    model_empty = model_q.size() == 0;
    model_head  = model_empty ? '0 : model_q[0];
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("wk_fifo: in_ready asserted in reset");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH))
  else $error("wk_fifo: push into a full fifo");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0)
  else $error("wk_fifo: out_valid with an empty fifo");

  a_valid_tracks_count :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> out_valid)
  else $error("wk_fifo: entries held but out_valid low");

  a_ready_tracks_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != COUNT_W'(DEPTH)))
  else $error("wk_fifo: in_ready does not match the fill level");

  a_count_update :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("wk_fifo: count does not follow push and pop");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("wk_fifo: output changed while stalled");

  // every entry leaves once, in the order it entered
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !model_empty && out_data == model_head)
  else $error("wk_fifo: popped entry is not the oldest one pushed");

  c_full_pop :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) && pop);

  c_empty_push :
  cover property (@(posedge clk) disable iff (!rst_n) count == '0 && push);

endmodule
