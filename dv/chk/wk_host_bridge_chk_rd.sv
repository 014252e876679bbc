module wk_host_bridge_chk_rd
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                               commit,
    input logic                               buffered,
    input logic [     SLOTS-1:0][WORDS_W-1:0] ring_words_q,
    input logic [    SLOT_W-1:0]              ring_head_q,
    input logic [      SLOT_W:0]              ring_count_q,
    input logic [RDBUF_ADDR_W:0]              used_q
);

  int held;

  // words of the reservations still in the ring
  always_comb begin
    held = 0;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (entry < int'(ring_count_q)) held += int'(ring_words_q[(int'(ring_head_q)+entry)%SLOTS]);
    end
  end

  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_count_q) <= SLOTS)
  else $error("wk_host_rdctl: %0d reservations held in a ring of %0d", ring_count_q, SLOTS);

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && buffered |-> int'(ring_count_q) < SLOTS)
  else $error("wk_host_rdctl: buffered read allocated with the ring full");

  a_used_words :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used_q) <= RDBUF_WORDS)
  else $error("wk_host_rdctl: %0d words used in a buffer of %0d", used_q, RDBUF_WORDS);

  a_used_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ring_count_q) <= SLOTS |-> int'(used_q) == held)
  else $error("wk_host_rdctl: %0d words used, the ring holds %0d", used_q, held);

endmodule
