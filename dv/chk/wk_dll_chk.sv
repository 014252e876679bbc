module wk_dll_chk
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // transmit boundary
    input logic                   tx_valid,
    input logic                   tx_ready,
    input logic    [  BEAT_W-1:0] tx_data,
    input logic                   tx_sop,
    input logic                   tx_eop,
    input wk_pkt_e                tx_type,
    input logic    [NBYTES_W-1:0] tx_nbytes,
    input logic                   tx_nullify,
    input logic                   link_reset,

    // stream toward the ingress
    input logic rx_tlp_valid,
    input logic rx_tlp_sop,
    input logic rx_tlp_eop,
    input logic rx_tlp_good,

    // stream from the egress
    input logic tx_tlp_valid,
    input logic tx_tlp_ready,
    input logic tx_tlp_sop,
    input logic tx_tlp_eop,

    // replay buffer state
    input logic [REPLAY_WORD_W-1:0] used,
    input logic [        SEQ_W-1:0] unacked,
    input logic                     replay_active,
    input logic                     commit_valid,
    input logic                     frame_start,
    input logic                     frame_busy,
    input logic                     frame_wr_valid,
    input logic                     frame_wr_ready,
    input logic                     halted,
    input logic                     init_done,
    input logic                     read_issue,
    input logic [REPLAY_WORD_W-1:0] read_addr,
    input logic [REPLAY_WORD_W-1:0] free_ptr,
    input logic [REPLAY_WORD_W-1:0] alloc_ptr,

    // link-down drop report
    input logic             uncorr_counted,
    input logic             drop_valid,
    input logic [SEQ_W-1:0] drop_count
);

  logic tx_open_q;
  logic rx_open_q;
  logic egress_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      tx_open_q     <= 1'b0;
      rx_open_q     <= 1'b0;
      egress_open_q <= 1'b0;
    end else begin
      if (tx_valid && tx_ready) tx_open_q <= !tx_eop;
      if (rx_tlp_valid) rx_open_q <= !rx_tlp_eop;
      if (tx_tlp_valid && tx_tlp_ready) egress_open_q <= !tx_tlp_eop;
    end
  end

  // transmit handshake
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      {tx_data, tx_sop, tx_eop, tx_type, tx_nbytes, tx_nullify}
  ))
  else $error("wk_dll: transmit beat changed before it was taken");

  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) tx_open_q |-> tx_valid)
  else $error("wk_dll: tx_valid fell inside a packet");

  a_tx_sop_between :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      tx_valid |-> tx_sop == !tx_open_q)
  else $error("wk_dll: packet start does not follow the previous end");

  a_tx_dllp_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_type == PKT_DLLP |->
      tx_sop && tx_eop && tx_nbytes == NBYTES_W'(6) && !tx_nullify)
  else $error("wk_dll: malformed dllp");

  a_tx_nullify_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_nullify |-> tx_eop && tx_type == PKT_TLP)
  else $error("wk_dll: nullify outside the last beat of a tlp");

  // bytes past the last one of a packet
  logic [BEAT_W-1:0] tail_mask;

  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) tail_mask[8*k+:8] = {8{k >= int'(tx_nbytes)}};
  end

  a_tx_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_eop |-> (tx_data & tail_mask) == '0)
  else $error("wk_dll: nonzero byte beyond tx_nbytes");

  a_tx_quiet_in_reset :
  assert property (@(posedge clk) !rst_n || !init_done |=> !tx_valid)
  else $error("wk_dll: transmit while initializing");

  // stream toward the ingress
  a_rx_sop_between :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      rx_tlp_valid |-> rx_tlp_sop == !rx_open_q)
  else $error("wk_dll: receive stream beats outside a tlp");

  a_rx_good_eop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tlp_valid && rx_tlp_good |-> rx_tlp_eop)
  else $error("wk_dll: good outside the last beat");

  // egress stream is taken whole tlps at a time
  a_egress_start :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      tx_tlp_valid && tx_tlp_ready && egress_open_q |-> !tx_tlp_sop)
  else $error("wk_dll: egress sop inside a tlp");

  // replay buffer limits
  a_used_below_full :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) < REPLAY_WORDS)
  else $error("wk_dll: replay buffer words wrapped");

  a_unacked_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(unacked) <= MAX_UNACKED)
  else $error("wk_dll: more than 2048 unacknowledged tlps");

  a_no_start_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !replay_active && !halted)
  else $error("wk_dll: new tlp started during a replay");

  a_commit_active :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !link_reset)
  else $error("wk_dll: tlp committed while the link is inactive");

  // a link write carries a beat already sent, so the buffer must take it
  a_link_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      init_done && frame_wr_valid |-> frame_wr_ready)
  else $error("wk_dll: replay buffer refused a link write");

  a_no_read_while_framing :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) read_issue |-> !frame_busy)
  else $error("wk_dll: replay read while the framer holds a tlp");

  a_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      read_issue |-> REPLAY_WORD_W'(read_addr - free_ptr) < REPLAY_WORD_W'(alloc_ptr - free_ptr))
  else $error("wk_dll: replay read of a free word");

  // every tlp unacknowledged at the entry to DL_Inactive is reported in one count, one cycle later
  logic [SEQ_W-1:0] drop_expected;

  assign drop_expected = unacked - SEQ_W'(uncorr_counted);

  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      link_reset
  ) |=> drop_valid == ($past(
      drop_expected
  ) != '0) && (!drop_valid || drop_count == $past(
      drop_expected
  )))
  else $error("wk_dll: link-down drop not reported whole in the cycle after DL_Inactive");

  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> $past(
      link_reset
  ) && !$past(
      link_reset, 2
  ))
  else $error("wk_dll: link-down drop reported outside the entry to DL_Inactive");

  a_drop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> drop_count != '0 && int'(drop_count) <= MAX_UNACKED)
  else $error("wk_dll: link-down drop count out of range");

  // the replay buffer is written whole before the scrubber starts
  logic [$clog2(INIT_CYCLES+1)-1:0] init_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) init_cycles_q <= '0;
    else if (!init_done) init_cycles_q <= init_cycles_q + 1'b1;
  end

  a_init_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(init_cycles_q) < INIT_CYCLES)
  else $error("wk_dll: replay buffer initialization longer than INIT_CYCLES");

  // cover points
  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(replay_active));
  c_halted :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(halted));
  c_nullify :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_ready && tx_nullify);
  c_drop_many :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && int'(drop_count) > 200);

endmodule
