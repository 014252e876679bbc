module wk_host_bridge_chk_dma
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   m_axi_rready,
    input logic                                   buf_ready,
    input logic                                   stray_beat,
    input logic [     DMA_SLOT_W:0]               used_q,
    input logic [DMABUF_FREE_W-1:0]               free_q,
    input logic [    NUM_PORTS-1:0][DMA_SLOT_W:0] arr_count_q,
    input logic [    NUM_PORTS-1:0][DMA_SLOT_W:0] em_count_q
);

  // reads counted by the cursors of all inputs
  int arriving;
  int emitting;

  always_comb begin
    arriving = 0;
    emitting = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      arriving += int'(arr_count_q[port]);
      emitting += int'(em_count_q[port]);
    end
  end

  // r is taken in every cycle once the buffer is initialized
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ready |-> m_axi_rready)
  else $error("wk_host_dmard: rready dropped");

  a_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_beat)
  else $error("wk_host_dmard: r beat of an id with no read outstanding");

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_q <= DMABUF_FREE_W'(DMABUF_WORDS))
  else $error("wk_host_dmard: more free words than the buffer holds");

  a_slots_cover_cursors :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_q <= (DMA_SLOT_W + 1)'(DMA_SLOTS) && arriving <= int'(used_q) && emitting <= int'(used_q))
  else $error("wk_host_dmard: a cursor counts more reads than slots in use");

  a_empty_all_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_q == '0 |-> free_q == DMABUF_FREE_W'(DMABUF_WORDS))
  else $error("wk_host_dmard: buffer words lost with no slot in use");

  // reads of four inputs or more receiving beats at once
  c_concurrent :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(
      {arr_count_q[0] != '0, arr_count_q[1] != '0, arr_count_q[2] != '0,
                  arr_count_q[3] != '0, arr_count_q[4] != '0, arr_count_q[5] != '0,
                  arr_count_q[6] != '0, arr_count_q[7] != '0}
  ) >= 4);

  // slots and buffer words in use at the cycle given by +host_state=CYCLE
  longint unsigned state_cycle;
  longint unsigned cycles = 0;

  initial if (!$value$plusargs("host_state=%d", state_cycle)) state_cycle = 0;

  always @(posedge clk) begin
    cycles++;
    if (state_cycle != 0 && cycles == state_cycle) begin
      $display("host bridge dma reads: %0d slots in use, %0d buffer words free", used_q, free_q);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (arr_count_q[port] != '0 || em_count_q[port] != '0)
          $display(
              "  input %0d: %0d receiving, %0d owing completions",
              port,
              arr_count_q[port],
              em_count_q[port]
          );
      end
    end
  end

endmodule
