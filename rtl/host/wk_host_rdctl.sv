module wk_host_rdctl
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input  logic                        alloc_valid,
    output logic                        alloc_ready,
    output logic          [ SLOT_W-1:0] alloc_slot,
    input  wk_host_slot_t               alloc_info,
    input  logic          [WORDS_W-1:0] alloc_words,
    input  logic                        alloc_force_buffer,

    // a slot's data has arrived, or it ended in error
    input logic              done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input logic              done_error,
    input logic [       1:0] done_resp,

    // a beat of a slot entered the r channel
    input logic              beat_valid,
    input logic [SLOT_W-1:0] beat_slot,
    input logic              beat_last,

    // slots whose beats come from the read buffer or are synthesized
    output logic              play_valid,
    input  logic              play_ready,
    output logic [SLOT_W-1:0] play_slot,

    // slot lookups
    input  logic          [SLOT_W-1:0] a_slot,
    output wk_host_slot_t              a_info,
    input  logic          [SLOT_W-1:0] b_slot,
    output wk_host_slot_t              b_info,

    // the burst offered on ar, whether a read of its id is outstanding, and the room left
    input  logic [AXI_SUB_ID_W-1:0] probe_id,
    output logic                    probe_busy,
    output logic [  RDBUF_ADDR_W:0] free_words
);

  localparam int USED_W = RDBUF_ADDR_W + 1;

  wk_host_slot_t [       SLOTS-1:0]              info_q;
  logic          [       SLOTS-1:0]              valid_q;
  logic          [       SLOTS-1:0]              tail_q;
  logic          [       SLOTS-1:0]              head_q;
  logic          [       SLOTS-1:0]              has_succ_q;
  logic          [       SLOTS-1:0][ SLOT_W-1:0] succ_q;
  logic          [       SLOTS-1:0]              done_q;
  logic          [       SLOTS-1:0]              playing_q;
  logic          [       SLOTS-1:0][ SLOT_W-1:0] entry_q;

  // allocation order of buffer space, reclaimed from the oldest
  logic          [       SLOTS-1:0][WORDS_W-1:0] ring_words_q;
  logic          [       SLOTS-1:0]              ring_freed_q;
  logic          [      SLOT_W-1:0]              ring_head_q;
  logic          [      SLOT_W-1:0]              ring_tail_q;
  logic          [        SLOT_W:0]              ring_count_q;
  logic          [RDBUF_ADDR_W-1:0]              base_q;
  logic          [      USED_W-1:0]              used_q;
  logic                                          reclaim;
  logic                                          ring_full;

  // beats are counted a cycle after they enter the r channel
  logic                                          beat_valid_q;
  logic          [      SLOT_W-1:0]              beat_slot_q;
  logic                                          beat_last_q;


  logic                                          look_q;
  logic          [       SLOTS-1:0]              match_q;
  logic          [       SLOTS-1:0]              cam;
  logic          [       SLOTS-1:0]              pred_live;
  logic                                          pred_any;
  logic          [      SLOT_W-1:0]              pred;
  logic                                          buffered;
  logic                                          words_fit;
  logic                                          room;
  logic                                          free_any_q;
  logic          [      SLOT_W-1:0]              free_q;
  logic                                          commit;
  logic                                          finish;

  logic          [       SLOTS-1:0]              playable;
  logic          [      SLOT_W-1:0]              rr_q;
  logic                                          pick_any;
  logic          [      SLOT_W-1:0]              pick;
  logic                                          load_play;

  function automatic logic [SLOT_W-1:0] first_set(input logic [SLOTS-1:0] vector);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int bit_index = SLOTS - 1; bit_index >= 0; bit_index--) begin
      if (vector[bit_index]) index = SLOT_W'(bit_index);
    end
    return index;
  endfunction

  // Look for the youngest outstanding read of the same id in one cycle and
  // decide in the next. Only one allocation is in flight, so the tail bits
  // cannot change in between except by a slot that finishes.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      cam[slot] = valid_q[slot] && tail_q[slot] && info_q[slot].id == alloc_info.id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else beat_valid_q <= beat_valid;
    beat_slot_q <= beat_slot;
    beat_last_q <= beat_last;
  end

  assign finish      = beat_valid_q && beat_last_q;
  assign pred_live   = match_q & valid_q & ~((SLOTS'(finish)) << beat_slot_q);
  assign pred_any    = |pred_live;
  assign pred        = first_set(pred_live);
  assign buffered    = (alloc_force_buffer || pred_any) && alloc_words != '0;
  assign words_fit   = used_q + USED_W'(alloc_words) <= USED_W'(RDBUF_WORDS);
  assign room        = !buffered || (!ring_full && words_fit);

  assign alloc_ready = rst_n && look_q && alloc_valid && free_any_q && room;
  assign alloc_slot  = free_q;
  assign commit      = alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_q <= 1'b0;
    end else begin
      look_q <= alloc_valid && !commit;
    end
    match_q    <= cam;
    free_any_q <= !(&valid_q);
    free_q     <= first_set(~valid_q);
  end

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= '0;
      tail_q     <= '0;
      head_q     <= '0;
      has_succ_q <= '0;
      done_q     <= '0;
      playing_q  <= '0;
    end else begin
      if (done_valid) done_q[done_slot] <= 1'b1;
      if (load_play) playing_q[pick] <= 1'b1;

      if (finish) begin
        valid_q[beat_slot_q]    <= 1'b0;
        tail_q[beat_slot_q]     <= 1'b0;
        head_q[beat_slot_q]     <= 1'b0;
        has_succ_q[beat_slot_q] <= 1'b0;
        done_q[beat_slot_q]     <= 1'b0;
        playing_q[beat_slot_q]  <= 1'b0;
        if (has_succ_q[beat_slot_q]) head_q[succ_q[beat_slot_q]] <= 1'b1;
      end

      if (commit) begin
        valid_q[free_q]    <= 1'b1;
        tail_q[free_q]     <= 1'b1;
        head_q[free_q]     <= !pred_any;
        has_succ_q[free_q] <= 1'b0;
        done_q[free_q]     <= alloc_info.error;
        playing_q[free_q]  <= 1'b0;
        if (pred_any) begin
          tail_q[pred]     <= 1'b0;
          has_succ_q[pred] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      info_q[free_q]          <= alloc_info;
      info_q[free_q].buffered <= buffered;
      info_q[free_q].base     <= base_q;
      info_q[free_q].sent     <= '0;
      entry_q[free_q]         <= ring_tail_q;
      if (pred_any) succ_q[pred] <= free_q;
    end
    if (done_valid) begin
      info_q[done_slot].error <= done_error;
      if (done_error) info_q[done_slot].resp <= done_resp;
    end
    if (beat_valid_q) info_q[beat_slot_q].sent <= info_q[beat_slot_q].sent + 1'b1;
  end

  // read buffer space
  assign reclaim   = ring_count_q != '0 && ring_freed_q[ring_head_q];
  assign ring_full = ring_count_q == (SLOT_W + 1)'(SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head_q  <= '0;
      ring_tail_q  <= '0;
      ring_count_q <= '0;
      base_q       <= '0;
      used_q       <= '0;
    end else begin
      ring_count_q <= ring_count_q + (SLOT_W + 1)'(commit && buffered) - (SLOT_W + 1)'(reclaim);
      used_q <= used_q + ((commit && buffered) ? USED_W'(alloc_words) : '0) -
          (reclaim ? USED_W'(ring_words_q[ring_head_q]) : '0);
      if (reclaim) ring_head_q <= ring_head_q + 1'b1;
      if (commit && buffered) begin
        ring_tail_q <= ring_tail_q + 1'b1;
        base_q      <= base_q + RDBUF_ADDR_W'(alloc_words);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit && buffered) begin
      ring_words_q[ring_tail_q] <= alloc_words;
      ring_freed_q[ring_tail_q] <= 1'b0;
    end
    if (finish && info_q[beat_slot_q].buffered) ring_freed_q[entry_q[beat_slot_q]] <= 1'b1;
  end

  // playback in round-robin order
  assign playable = valid_q & head_q & done_q & ~playing_q;

  always_comb begin
    logic [SLOTS-1:0] upper;
    upper    = playable & ~((SLOTS'(1) << rr_q) - 1'b1);
    pick_any = |playable;
    pick     = (|upper) ? first_set(upper) : first_set(playable);
  end

  assign load_play = pick_any && (!play_valid || play_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      play_valid <= 1'b0;
      rr_q       <= '0;
    end else if (!play_valid || play_ready) begin
      play_valid <= pick_any;
      if (pick_any) rr_q <= pick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_play) play_slot <= pick;
  end

  always_comb begin
    probe_busy = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (valid_q[slot] && info_q[slot].id == probe_id) probe_busy = 1'b1;
    end
  end

  // The record of a finished read stays in the ring until every older one is
  // reclaimed, so the ring can fill while slots are free. A full ring then
  // holds back buffered reads on ar and at allocation, as a full buffer does.
  assign free_words = ring_full ? '0 : USED_W'(RDBUF_WORDS) - used_q;

  assign a_info = info_q[a_slot];
  assign b_info = info_q[b_slot];

endmodule
