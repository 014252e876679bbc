localparam int RAM_WORDS = 256;
localparam longint ACK_LIMIT_GEN3_X4_512 = 69;
localparam longint LONGEST_PACKET_CYCLES = 60;

// longer than two InitFC resend periods of the block
localparam int INIT_HOLD_CYCLES = 600;

// data link share of the idle-latency budget on the transmit side
localparam longint TX_FRAMING_CYCLES = 2;

// one bit of every replay buffer word, or two bits of one 64-bit lane
task automatic upset_all_words(bit double);
  for (int w = 0; w < RAM_WORDS; w++) begin
    u_dll.u_replay.u_ram.u_ram.u_upset.flip(w, 5);
    if (double) u_dll.u_replay.u_ram.u_ram.u_upset.flip(w, 9);
  end
endtask

task automatic wait_first(int count);
  int waited;
  waited = 0;
  while (tlps_first < count) begin
    @(posedge clk);
    waited++;
    if (waited > IDLE_TIMEOUT) begin
      fail($sformatf("only %0d of %0d tlps were transmitted", tlps_first, count));
      return;
    end
  end
endtask

task automatic drop_expectations();
  gen_q.delete();
  egress_words_q.delete();
  egress_busy = 1'b0;
  tx_tlp.valid <= 1'b0;
  egress_q.delete();
  egress_nullify_q.delete();
  expect_partner_q.delete();
  wk_lp_pkg::lp[PORT].tx_q.delete();
  wk_lp_pkg::lp[PORT].rx_q.delete();
  expect_block_q.delete();
  forget_sent();
  forget_limits();
endtask

task automatic link_cycle_down(int down_cycles);
  phy_pull_down();
  repeat (down_cycles) @(posedge clk);
  drop_expectations();
  reset_advertised();
  phy_release_down();
  wait_active();
endtask

// Acks of one tlp at a time, each inside the replay timer, so the buffer fills at
// the link rate without a replay. A refusal counts while the link is idle, so
// the link pace is not taken for a lack of room.
localparam int ACK_TRICKLE_CYCLES = 200;

task automatic fill_window(int cycles, output int stalled, output int most);
  stalled = 0;
  most = 0;
  fork
    forever begin
      repeat (ACK_TRICKLE_CYCLES) @(posedge clk);
      inject_acknak(1'b0, ack_ahead(1));
    end
  join_none
  repeat (cycles) begin
    @(posedge clk);
    if (tx_tlp.valid && tx_tlp.sop && !tx_tlp.ready && !tx_valid && fc.init_done) stalled++;
    if (outstanding_words() > most) most = outstanding_words();
  end
  disable fork;
endtask

// tests
task automatic test_traffic();
  start();
  traffic(300);
  wait_idle();
  if (block_delivered != 300 || partner_delivered != 300) fail("not every tlp was delivered");
  if (tlps_replayed != 0) fail("replay on a clean link");
  if (acks_sent == 0 || updates_sent == 0) fail("no ack or updatefc sent");
  foreach (err_count[e]) if (err_count[e] != 0) fail($sformatf("error bit %0d raised", e));
endtask

task automatic test_fc_init();
  partner_credits(20, 100, 10, 20, 30, 0);

  // the partner answers only after two of our resend periods
  wk_lp_pkg::lp[PORT].hold_init = 1'b1;
  fork
    begin
      @(posedge link_up);
      repeat (INIT_HOLD_CYCLES) @(posedge clk);
      wk_lp_pkg::lp[PORT].hold_init = 1'b0;
    end
  join_none
  start();
  if (!lim_seen[0] || lim_hdr[0] != 20 || lim_data[0] != 100 || lim_hdr_inf[0] || lim_data_inf[0]) begin
    fail("posted limits differ from the partner's initfc");
  end
  if (!lim_seen[1] || lim_hdr[1] != 10 || lim_data[1] != 20) fail("non-posted limits differ");
  if (!lim_seen[2] || lim_hdr[2] != 30 || !lim_data_inf[2] || lim_hdr_inf[2]) begin
    fail("completion limits differ");
  end
  if (u_partner.limit_hdr[0] != ADV_PH || u_partner.limit_data[0] != ADV_PD ||
        u_partner.limit_hdr[1] != ADV_NPH || u_partner.limit_data[1] != ADV_NPD ||
        u_partner.limit_hdr[2] != ADV_CPLH || u_partner.limit_data[2] != ADV_CPLD) begin
    fail("partner did not receive the advertised credits");
  end
  if (init_fc_sent < 6) fail("fewer than two initfc sets sent");
  if (!cfg.dl_active || !cfg.link_up) fail("link status not active");
  traffic(200, 64);
  wait_idle();
  if (wk_tb_pkg::errors != 0) fail("credits of the partner exceeded");
endtask

task automatic test_rx_bad_lcrc();
  start();
  wk_lp_pkg::lp[PORT].corrupt_tx_pct = 15;
  traffic(300);
  wait_idle();
  expect_some(ERR_BAD_TLP);
  if (naks_sent == 0) fail("no nak for a bad lcrc");
  if (naks_sent > err_count[ERR_BAD_TLP]) fail("more naks than bad tlps");
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_rx_duplicate();
  start();
  wk_lp_pkg::lp[PORT].replay_timeout = 24;
  traffic(200, 8);
  wait_idle();
  if (wk_lp_pkg::lp[PORT].tlps_replayed == 0) fail("partner never replayed");
  if (block_dropped == 0) fail("no duplicate reached the block");
  expect_no(ERR_BAD_TLP);
  if (naks_sent != 0) fail("nak for a duplicate");
endtask

task automatic test_rx_nullified();
  start();
  wk_lp_pkg::lp[PORT].nullify_tx_pct = 20;
  traffic(200);
  wait_idle();
  if (block_dropped == 0) fail("no nullified tlp reached the block");
  expect_no(ERR_BAD_TLP);
  if (naks_sent != 0) fail("nak for a nullified tlp");
endtask

task automatic test_egress_nullify();
  start();
  nullified_mix(200, 16, 4);
  wait_idle();
  if (wk_lp_pkg::lp[PORT].naks_sent != 0) fail("egress nullify used up a sequence number");
  if (egress_withdrawn == 0) fail("no tlp was withdrawn by the egress");
  if (tlps_nullified != egress_withdrawn) begin
    fail($sformatf("%0d withdrawn tlps, %0d nullified on the link", egress_withdrawn, tlps_nullified
         ));
  end
  if (partner_delivered != egress_sent) fail("delivered count differs");
endtask

// first transmission of a tlp on an idle link, from the egress handshake of its
// first beat to its first packet beat presented with tx_valid
task automatic test_tx_latency();
  longint taken_at;
  longint worst;
  start();
  partner_credits(0, 0, 0, 0, 0, 0);
  worst = 0;
  for (int i = 0; i < 24; i++) begin
    wait_idle();
    send_block(make_tlp(i % 3, 1 + 5 * i, i));
    taken_at = -1;
    while (taken_at < 0) begin
      @(posedge clk);
      if (tx_tlp.valid && tx_tlp.ready && tx_tlp.sop) taken_at = cycle;
    end
    while (!(tx_valid && tx_sop && tx_type == PKT_TLP)) @(posedge clk);
    if (cycle - taken_at > worst) worst = cycle - taken_at;
    if (cycle - taken_at > TX_FRAMING_CYCLES) begin
      fail($sformatf(
           "tlp %0d took %0d cycles to the link, the budget is %0d",
           i,
           cycle - taken_at,
           TX_FRAMING_CYCLES
           ));
    end
  end
  wait_idle();
  $display("tx_latency: first transmission in at most %0d cycles", worst);
  if (tlps_replayed != 0) fail("replay on a clean link");
  if (partner_delivered != 24) fail("not every tlp was delivered");
endtask

// a tlp from the partner, from its last packet beat on the receive stream to
// the last beat toward the ingress, which carries the verdict
localparam longint RX_VERDICT_CYCLES = 2;

task automatic test_rx_latency();
  longint arrived_at;
  longint worst;
  start();
  worst = 0;
  for (int i = 0; i < 24; i++) begin
    wait_idle();
    send_partner(make_tlp(i % 3, 1 + 5 * i, i));
    arrived_at = -1;
    while (arrived_at < 0) begin
      @(posedge clk);
      if (rx_valid && rx_eop && rx_type == PKT_TLP) arrived_at = cycle;
    end
    while (!(rx_tlp.valid && rx_tlp.eop)) @(posedge clk);
    if (cycle - arrived_at > worst) worst = cycle - arrived_at;
    if (cycle - arrived_at > RX_VERDICT_CYCLES) begin
      fail($sformatf(
           "tlp %0d took %0d cycles to its verdict, the budget is %0d",
           i,
           cycle - arrived_at,
           RX_VERDICT_CYCLES
           ));
    end
  end
  wait_idle();
  $display("rx_latency: verdict in at most %0d cycles", worst);
  if (block_delivered != 24) fail("not every tlp was delivered");
endtask

// gaps of the egress inside a tlp cut the packet short, and the replay sends it whole
task automatic test_egress_gaps();
  start();
  egress_bubble_percent = 30;
  traffic(300, 32);
  wait_idle(400_000);
  egress_bubble_percent = 0;
  $display("egress_gaps: %0d packets cut short, %0d replayed", tlps_skipped, tlps_replayed);
  if (block_delivered != 300 || partner_delivered != 300) fail("not every tlp was delivered");
  if (tlps_nullified == 0) fail("no gap reached the link");
  if (wk_lp_pkg::lp[PORT].naks_sent > tlps_nullified)
    fail("partner sent more naks than packets cut short");
  expect_no(ERR_DL_PROTOCOL);
  expect_no(ERR_UNCORR_INTERNAL);
endtask

// 16-byte tlps streamed both ways, so that acks and updatefc share the link, must
// keep the transmit side busy while the egress has a tlp waiting
localparam real LINK_BYTES_PER_CYCLE = 10.256;
localparam int STREAM_TLPS = 3000;
localparam int STREAM_CYCLES = 5000;

task automatic test_tx_stream();
  longint unsigned first_bytes;
  longint waiting;
  real busy;
  partner_credits(0, 0, 0, 0, 0, 0);
  start();
  for (int i = 0; i < STREAM_TLPS; i++) begin
    send_block(make_tlp(0, 1, i));
    send_partner(make_tlp(0, 1, i));
  end
  repeat (200) @(posedge clk);

  first_bytes = wk_lp_pkg::lp[PORT].tx_bytes;
  waiting = 0;
  repeat (STREAM_CYCLES) begin
    @(posedge clk);
    if (egress_q.size() != 0) waiting++;
  end
  busy = real'(wk_lp_pkg::lp[PORT].tx_bytes - first_bytes) /
      (LINK_BYTES_PER_CYCLE * real'(waiting));
  $display("tx_stream: link busy %0.1f%% of %0d cycles with a tlp waiting", 100.0 * busy, waiting);
  if (waiting < STREAM_CYCLES) fail("the egress ran dry during the measurement");
  if (busy < 0.95) fail($sformatf("link busy %0.3f with 16-byte tlps, the target is 0.95", busy));

  wait_idle();
  if (block_delivered != STREAM_TLPS || partner_delivered != STREAM_TLPS) begin
    fail("not every tlp was delivered");
  end
  if (tlps_replayed != 0) fail("replay on a clean link");
endtask

// 12-byte reads from the partner back to back. On a Gen3 x4 link each takes 20
// bytes with its framing, and every DLLP 8 bytes, so the receive stream must
// carry what the partner sent in the time the link took to send it.
localparam int SHORT_TLPS = 2000;

task automatic test_rx_short_stream();
  longint first;
  longint last;
  int tlps;
  int dllps;
  real link_cycles;
  start();
  for (int i = 0; i < SHORT_TLPS; i++) send_partner(make_tlp(1, 1, i));
  first = -1;
  last  = 0;
  tlps  = 0;
  dllps = 0;
  while (tlps < SHORT_TLPS && cycle < longint'(WATCHDOG_CYCLES) - 64'd1000) begin
    @(posedge clk);
    if (rx_valid && rx_sop && rx_type == PKT_TLP && first < 0) first = cycle;
    if (rx_valid && rx_eop && first >= 0) begin
      if (rx_type == PKT_TLP) tlps++;
      else dllps++;
      last = cycle;
    end
  end
  link_cycles = (20.0 * tlps + 8.0 * dllps) / LINK_BYTES_PER_CYCLE;
  $display(
      "rx_short_stream: %0d tlp and %0d dllp packets crossed the receive stream in %0d cycles,",
      tlps, dllps, last - first + 1, " the link took %0.1f", link_cycles);
  wait_idle();
  $display("rx_short_stream: hold peak %0.1f bytes, %0d overflows, %0d tlps lost, %0d replayed",
           real'(wk_lp_pkg::lp[PORT].rx_hold_peak) / 1000.0, wk_lp_pkg::lp[PORT].rx_overflows,
           wk_lp_pkg::lp[PORT].rx_lost_tlps, wk_lp_pkg::lp[PORT].tlps_replayed);
  if (block_delivered != SHORT_TLPS) fail("not every tlp was delivered");
  if (naks_sent != rx_expect_naks || err_count[ERR_BAD_TLP] != rx_expect_bad_tlps) begin
    fail($sformatf(
         "%0d naks and %0d bad tlps, the receive rules give %0d and %0d",
         naks_sent,
         err_count[ERR_BAD_TLP],
         rx_expect_naks,
         rx_expect_bad_tlps
         ));
  end
  // the physical layer model may start the stream with a beat's budget in hand
  if (real'(last - first + 1) > link_cycles + 4.0) begin
    fail($sformatf(
         "the receive stream took %0d cycles for %0.1f cycles of the link",
         last - first + 1,
         link_cycles
         ));
  end
endtask

// UpdateFC DLLPs placed on the partner's link at once, so that they leave back to back
function automatic void partner_updates(int count, int hdr, int data, int data_step);
  for (int k = 1; k <= count; k++) begin
    wk_lp_pkg::packet_t packet;
    packet.bytes = wk_tb_pkg::dllp_packet(
        wk_tb_pkg::dllp_fc(wk_tb_pkg::DLLP_UPDATE_FC, 0, 8'(hdr), 12'(data + data_step * k)), 1'b0);
    packet.dllp = 1'b1;
    packet.nullified = 1'b0;
    packet.cut = 1'b0;
    packet.tlp = null;
    wk_lp_pkg::lp[PORT].to_block.push_back(packet);
  end
endfunction

// partner tlps that cycle through a 12-byte read and writes of 1, 8, 35, 16 and 3 dwords
localparam int MIXED_DWORDS[6] = '{0, 1, 8, 35, 16, 3};

function automatic void partner_mixed(int count, int tag);
  for (int i = 0; i < count; i++) begin
    int dwords = MIXED_DWORDS[i%6];
    send_partner(dwords == 0 ? make_tlp(1, 1, tag + i) : make_tlp(0, dwords, tag + i));
  end
endfunction

// Waits for the partner's link to empty, so that the next packets start on an idle link.
task automatic partner_link_quiet();
  int waited;
  waited = 0;
  while (wk_lp_pkg::lp[PORT].to_block.size() != 0 || wk_lp_pkg::lp[PORT].tx_busy) begin
    @(posedge clk);
    waited++;
    if (waited > IDLE_TIMEOUT) begin
      fail("the partner's link did not empty");
      return;
    end
  end
  repeat (20) @(posedge clk);
endtask

// The first run of receive beats in consecutive cycles, with the link bytes of
// its beats, framing included, and its UpdateFC-P DLLPs.
int rx_run_cycles;
int rx_run_bytes;
int rx_run_dllps;
int posted_limits_q[$];

task automatic watch_rx_run();
  rx_run_cycles = 0;
  rx_run_bytes  = 0;
  rx_run_dllps  = 0;
  while (!rx_valid) @(posedge clk);
  while (rx_valid) begin
    rx_run_cycles++;
    rx_run_bytes += (rx_eop ? int'(rx_nbytes) : BEAT_BYTES) + (rx_sop ? 2 : 0);
    if (rx_type == PKT_DLLP && rx_data[7:0] == wk_tb_pkg::DLLP_UPDATE_FC) rx_run_dllps++;
    @(posedge clk);
  end
endtask

// posted limits the block takes, and the UpdateFC-P DLLPs presented to it
int posted_updates_presented;

initial
  forever begin
    @(posedge clk);
    if (rst_n && fc.lim_valid[0]) posted_limits_q.push_back(int'(fc.lim_data[0]));
    if (rst_n && rx_valid && rx_type == PKT_DLLP && rx_data[7:0] == wk_tb_pkg::DLLP_UPDATE_FC)
      posted_updates_presented++;
  end

// 64 DLLPs back to back fill the hold by about 2.3 bytes each, TLPs longer than
// 12 bytes empty it again, and the physical layer presents a beat in every
// cycle until it has caught up with the link.
localparam int CATCH_UP_DLLPS = 64;
localparam int CATCH_UP_TLPS = 60;
localparam int CATCH_UP_STEP = 4;
localparam int CATCH_UP_HOLD_BYTES = 120;

task automatic test_rx_hold_catch_up();
  int  base;
  real behind;
  start();
  wk_lp_pkg::lp[PORT].hold_updates[0] = 1'b1;
  partner_link_quiet();
  posted_limits_q.delete();
  base = wk_lp_pkg::lp[PORT].adv_data[0];
  partner_updates(CATCH_UP_DLLPS, wk_lp_pkg::lp[PORT].adv_hdr[0], base, CATCH_UP_STEP);
  partner_mixed(CATCH_UP_TLPS, 0);
  watch_rx_run();
  wait_idle();
  wk_lp_pkg::lp[PORT].hold_updates[0] = 1'b0;

  behind = LINK_BYTES_PER_CYCLE * real'(rx_run_cycles) - real'(rx_run_bytes);
  $display("rx_hold_catch_up: %0d beats in consecutive cycles carrying %0d link bytes, %0d dllps,",
           rx_run_cycles, rx_run_bytes, rx_run_dllps, " hold peak %0.1f bytes",
           real'(wk_lp_pkg::lp[PORT].rx_hold_peak) / 1000.0);

  // the hold built up and drained one beat per cycle
  if (wk_lp_pkg::lp[PORT].rx_hold_peak < 1000 * CATCH_UP_HOLD_BYTES) begin
    fail($sformatf(
         "the hold reached only %0d of %0d bytes",
         wk_lp_pkg::lp[PORT].rx_hold_peak / 1000,
         CATCH_UP_HOLD_BYTES
         ));
  end
  if (rx_run_dllps != CATCH_UP_DLLPS || rx_run_cycles <= CATCH_UP_DLLPS)
    fail("the tlps did not follow the dllps in consecutive cycles");
  if (behind >= real'(BEAT_BYTES + 2))
    fail($sformatf("the stream paused %0.1f bytes behind the link", behind));
  if (wk_lp_pkg::lp[PORT].rx_overflows != 0 || wk_lp_pkg::lp[PORT].rx_lost_tlps != 0 ||
      wk_lp_pkg::lp[PORT].rx_lost_dllps != 0)
    fail("the hold passed its bound");

  // every tlp once and in order, every dllp's limit taken
  if (block_delivered != CATCH_UP_TLPS) fail("not every tlp was delivered");
  if (posted_limits_q.size() != CATCH_UP_DLLPS) begin
    fail($sformatf(
         "%0d posted limits taken for %0d UpdateFCs", posted_limits_q.size(), CATCH_UP_DLLPS));
  end
  foreach (posted_limits_q[k]) begin
    if (posted_limits_q[k] != (base + CATCH_UP_STEP * (k + 1)) % 4096) begin
      fail($sformatf(
           "posted limit %0d is %0d, the UpdateFC carried %0d",
           k,
           posted_limits_q[k],
           (base + CATCH_UP_STEP * (k + 1)) % 4096
           ));
    end
  end
  if (naks_sent != 0 || wk_lp_pkg::lp[PORT].tlps_replayed != 0)
    fail("nak or replay on a clean link");
  foreach (err_count[e]) if (err_count[e] != 0) fail($sformatf("error bit %0d raised", e));
endtask

// A run of DLLPs close to the bound and 12-byte reads take the hold past it, so
// the physical layer loses packets and retrains. The block Naks the first TLP
// ahead of NEXT_RCV_SEQ and the partner replays.
localparam int OVERFLOW_DLLPS = 150;
localparam int OVERFLOW_READS = 200;
localparam int OVERFLOW_TLPS = 30;
localparam int HOLD_BOUND_BYTES = 384;

task automatic test_rx_hold_overflow();
  int retrains;
  int downs;
  int limits;
  start();
  wk_lp_pkg::lp[PORT].hold_updates[0] = 1'b1;
  partner_link_quiet();
  posted_limits_q.delete();
  posted_updates_presented = 0;
  retrains = wk_lp_pkg::lp[PORT].retrains;
  downs = wk_lp_pkg::lp[PORT].link_downs;
  partner_updates(OVERFLOW_DLLPS, wk_lp_pkg::lp[PORT].adv_hdr[0], wk_lp_pkg::lp[PORT].adv_data[0],
                  0);
  for (int i = 0; i < OVERFLOW_READS; i++) send_partner(make_tlp(1, 1, i));
  partner_mixed(OVERFLOW_TLPS, OVERFLOW_READS);
  watch_rx_run();
  wait_idle();
  wk_lp_pkg::lp[PORT].hold_updates[0] = 1'b0;
  limits = 0;
  foreach (posted_limits_q[k]) if (posted_limits_q[k] == wk_lp_pkg::lp[PORT].adv_data[0]) limits++;

  $display("rx_hold_overflow: hold peak %0.1f bytes, %0d overflows, %0d tlps and %0d dllps lost,",
           real'(wk_lp_pkg::lp[PORT].rx_hold_peak) / 1000.0, wk_lp_pkg::lp[PORT].rx_overflows,
           wk_lp_pkg::lp[PORT].rx_lost_tlps, wk_lp_pkg::lp[PORT].rx_lost_dllps,
           " %0d retrains, %0d naks, %0d bad tlps, %0d replayed",
           wk_lp_pkg::lp[PORT].retrains - retrains, naks_sent, err_count[ERR_BAD_TLP],
           wk_lp_pkg::lp[PORT].tlps_replayed);

  // the hold reached its bound, lost tlps and retrained
  if (wk_lp_pkg::lp[PORT].rx_hold_peak < 1000 * (HOLD_BOUND_BYTES - BEAT_BYTES))
    fail($sformatf("the hold reached only %0d bytes", wk_lp_pkg::lp[PORT].rx_hold_peak / 1000));
  if (rx_run_cycles < OVERFLOW_DLLPS - wk_lp_pkg::lp[PORT].rx_lost_dllps)
    fail("the dllps were not presented in consecutive cycles");
  if (wk_lp_pkg::lp[PORT].rx_overflows == 0 || wk_lp_pkg::lp[PORT].rx_lost_tlps == 0)
    fail("no tlp was lost at the bound");
  if (wk_lp_pkg::lp[PORT].retrains - retrains != wk_lp_pkg::lp[PORT].rx_overflows)
    fail("the link did not retrain once for each overflow");
  if (wk_lp_pkg::lp[PORT].link_downs != downs || !link_up) fail("the link went down");

  // a nak for each loss, a replay, and every tlp once and in order
  if (naks_sent == 0 || naks_sent != rx_expect_naks) begin
    fail($sformatf("the block sent %0d naks, the receive rules give %0d", naks_sent, rx_expect_naks
         ));
  end
  if (wk_lp_pkg::lp[PORT].naks_received != naks_sent) fail("the partner did not take every nak");
  if (wk_lp_pkg::lp[PORT].tlps_replayed < wk_lp_pkg::lp[PORT].rx_lost_tlps)
    fail("the partner replayed fewer tlps than were lost");
  if (block_delivered != OVERFLOW_READS + OVERFLOW_TLPS) fail("not every tlp was delivered");

  // counters
  if (err_count[ERR_BAD_TLP] != rx_expect_bad_tlps) begin
    fail($sformatf(
         "ERR_BAD_TLP raised %0d times for %0d tlps ahead of NEXT_RCV_SEQ",
         err_count[ERR_BAD_TLP],
         rx_expect_bad_tlps
         ));
  end
  if (posted_updates_presented < OVERFLOW_DLLPS - wk_lp_pkg::lp[PORT].rx_lost_dllps)
    fail("UpdateFCs went missing beyond those lost at the bound");
  if (limits != posted_updates_presented || posted_limits_q.size() != limits) begin
    fail($sformatf(
         "%0d posted limits taken for %0d UpdateFCs presented",
         posted_limits_q.size(),
         posted_updates_presented
         ));
  end
  if (drop_reports != 0 || uncorr_count != 0) fail("discards reported without a link down");
  foreach (err_count[e])
    if (e != ERR_BAD_TLP && err_count[e] != 0) fail($sformatf("error bit %0d raised", e));
endtask

task automatic test_nak_ackd_seq();
  start();
  partner_ack_delay(100_000);
  traffic(12, 16, 1'b0);
  wait_first(12);
  repeat (20) @(posedge clk);
  inject_acknak(1'b1, last_ack_seq);
  repeat (400) @(posedge clk);
  if (tlps_replayed == 0) fail("nak of ACKD_SEQ replayed nothing");
  if (first_replay_seq != 0) fail($sformatf("replay started at %0d, not at 0", first_replay_seq));
  expect_no(ERR_DL_PROTOCOL);
  partner_ack_delay(-1);
  wait_idle();
endtask

task automatic test_ack_repeat();
  start();
  partner_ack_delay(600);
  traffic(40, 8, 1'b0);
  wait_idle();
  expect_some(ERR_REPLAY_TIMEOUT);
  for (int i = 0; i < 4; i++) inject_acknak(1'b0, last_ack_seq);
  repeat (600) @(posedge clk);
  expect_no(ERR_DL_PROTOCOL);
  clear_counts();
  partner_ack_delay(-1);
  traffic(40, 8);
  wait_idle();
  foreach (err_count[e])
    if (err_count[e] != 0) fail($sformatf("error bit %0d after repeated acks", e));
endtask

task automatic test_acknak_invalid();
  start();
  traffic(50, 8, 1'b0);
  wait_idle();
  inject_acknak(1'b0, seq_add(next_new_seq, 5));
  repeat (10) @(posedge clk);
  if (err_count[ERR_DL_PROTOCOL] != 1) fail("ack beyond NEXT_TRANSMIT_SEQ not flagged once");
  inject_acknak(1'b1, seq_add(last_ack_seq, -3));
  repeat (10) @(posedge clk);
  if (err_count[ERR_DL_PROTOCOL] != 2) fail("nak behind ACKD_SEQ not flagged");
  traffic(50, 8);
  wait_idle();
  if (tlps_replayed != 0) fail("an invalid nak started a replay");
endtask

task automatic test_seq_wrap_replay();
  start();
  writes(4080, 1);
  wait_idle(400_000);
  partner_ack_delay(700);
  writes(40, 1, 5);
  wait_first(4110);
  inject_acknak(1'b1, last_ack_seq);
  wait_idle();
  partner_ack_delay(-1);
  traffic(20, 8);
  wait_idle();
  if (next_new_seq > 100) fail("sequence numbers did not wrap");
  if (tlps_replayed == 0) fail("no replay across the wrap");
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_nak_mid_replay();
  start();
  partner_ack_delay(100_000);
  traffic(20, 32, 1'b0);
  wait_first(20);
  repeat (10) @(posedge clk);
  inject_acknak(1'b1, last_ack_seq);
  repeat (30) @(posedge clk);
  inject_acknak(1'b1, last_ack_seq);
  repeat (30) @(posedge clk);
  inject_acknak(1'b0, ack_ahead(3));
  repeat (40) @(posedge clk);
  inject_acknak(1'b1, last_ack_seq);
  partner_ack_delay(-1);
  wait_idle();
  if (tlps_replayed == 0) fail("no replay");
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_nak_storm();
  start();
  partner_ack_delay(100_000);
  traffic(10, 32, 1'b0);
  wait_first(10);
  for (int i = 0; i < 4; i++) inject_q.push_back(dllp_packet(ack_nak(DLLP_NAK, last_ack_seq)));
  wait (inject_q.size() == 0);
  repeat (20) @(posedge clk);
  if (retrain_count != 1) fail($sformatf("%0d retrain pulses after four naks", retrain_count));
  if (err_count[ERR_REPLAY_ROLLOVER] != 1) fail("no replay rollover");
  partner_ack_delay(-1);
  wait_idle();
  wk_lp_pkg::lp[PORT].nak_storm = 8;
  traffic(50, 8);
  wait_idle();
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_dllp_drop_dup();
  partner_credits(0, 0, 0, 0, 0, 0);
  start();
  wk_lp_pkg::lp[PORT].drop_dllp_pct = 15;
  wk_lp_pkg::lp[PORT].dup_dllp_pct  = 15;
  wk_lp_pkg::lp[PORT].bad_dllp_pct  = 20;
  traffic(300);
  wait_idle();
  partner_clear_faults();
  if (bad_dllps_seen == 0) fail("the partner damaged no dllp");
  if (err_count[ERR_BAD_DLLP] != bad_dllps_seen) begin
    fail($sformatf("%0d bad dllps flagged, %0d received", err_count[ERR_BAD_DLLP], bad_dllps_seen));
  end
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_replay_timeout();
  start();
  partner_ack_delay(1000);
  traffic(60, 16, 1'b0);
  wait_idle();
  expect_some(ERR_REPLAY_TIMEOUT);
  if (wk_lp_pkg::lp[PORT].duplicates_received == 0) fail("partner saw no replayed tlp");
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_replay_sbe();
  start();
  partner_ack_delay(100_000);
  traffic(16, 32, 1'b0);
  wait_first(16);
  repeat (20) @(posedge clk);
  upset_all_words(1'b0);
  inject_acknak(1'b1, last_ack_seq);
  partner_ack_delay(-1);
  wait_idle();
  if (tlps_replayed == 0) fail("no replay");
  expect_some(ERR_CORR_INTERNAL);
  expect_no(ERR_UNCORR_INTERNAL);
  if (tlps_nullified != 0) fail("corrected word nullified");
endtask

task automatic test_replay_dbe();
  int after;
  start();
  partner_ack_delay(100_000);
  traffic(8, 32, 1'b0);
  wait_first(8);
  repeat (20) @(posedge clk);
  upset_all_words(1'b1);
  inject_acknak(1'b1, last_ack_seq);
  repeat (300) @(posedge clk);
  if (tlps_nullified != 1) fail($sformatf("%0d nullified tlps, expected 1", tlps_nullified));
  if (err_count[ERR_UNCORR_INTERNAL] != 1) fail("no uncorrectable error");
  after = tlps_first + tlps_replayed;
  traffic(1, 4, 1'b0);
  repeat (500) @(posedge clk);
  if (tlps_first + tlps_replayed != after) fail("tlps sent after the double-bit error");
  if (uncorr_count != 1) fail($sformatf("%0d uncorrectable discards, expected 1", uncorr_count));
  discard_count = 0;
  link_cycle_down(100);
  repeat (20) @(posedge clk);
  if (discard_count != 7)
    fail($sformatf("%0d replay discards at link down, expected 7", discard_count));
  if (uncorr_count != 1) fail("the nullified tlp was counted again at link down");
  partner_ack_delay(-1);
  traffic(30, 8);
  wait_idle();
endtask

// Two bits of byte 31 in every word, which a one-word packet of 22 bytes never
// sends, so the closing beat of the nullified replay must mask them.
localparam int TAIL_BIT = 3 * 72 + 56;

task automatic test_replay_dbe_tail();
  start();
  partner_ack_delay(100_000);
  writes(8, 1);
  wait_first(8);
  repeat (20) @(posedge clk);
  for (int w = 0; w < RAM_WORDS; w++) begin
    u_dll.u_replay.u_ram.u_ram.u_upset.flip(w, TAIL_BIT);
    u_dll.u_replay.u_ram.u_ram.u_upset.flip(w, TAIL_BIT + 5);
  end
  inject_acknak(1'b1, last_ack_seq);
  repeat (300) @(posedge clk);
  if (tlps_nullified != 1) fail($sformatf("%0d nullified tlps, expected 1", tlps_nullified));
  if (err_count[ERR_UNCORR_INTERNAL] != 1) fail("no uncorrectable error");
  if (uncorr_count != 1) fail($sformatf("%0d uncorrectable discards, expected 1", uncorr_count));
  discard_count = 0;
  link_cycle_down(100);
  repeat (20) @(posedge clk);
  if (discard_count != 7)
    fail($sformatf("%0d replay discards at link down, expected 7", discard_count));
  partner_ack_delay(-1);
  traffic(20, 8);
  wait_idle();
endtask

// Two check bits of lane 0 in every word leave the data intact, so the nullified
// replay must carry exactly the complement of its lcrc. A packet of 34 bytes
// has its lcrc split over the end of its first word and the start of its last.
localparam int CHECK_BIT = 64;

task automatic test_replay_dbe_split_lcrc();
  start();
  partner_ack_delay(100_000);
  writes(8, 4);
  wait_first(8);
  repeat (20) @(posedge clk);
  for (int w = 0; w < RAM_WORDS; w++) begin
    u_dll.u_replay.u_ram.u_ram.u_upset.flip(w, CHECK_BIT);
    u_dll.u_replay.u_ram.u_ram.u_upset.flip(w, CHECK_BIT + 2);
  end
  inject_acknak(1'b1, last_ack_seq);
  repeat (300) @(posedge clk);
  if (tlps_nullified != 1) fail($sformatf("%0d nullified tlps, expected 1", tlps_nullified));
  if (lcrc_complemented != 1) fail("the nullified replay does not carry the complemented lcrc");
  if (uncorr_count != 1) fail($sformatf("%0d uncorrectable discards, expected 1", uncorr_count));
  discard_count = 0;
  link_cycle_down(100);
  repeat (20) @(posedge clk);
  if (discard_count != 7)
    fail($sformatf("%0d replay discards at link down, expected 7", discard_count));
  partner_ack_delay(-1);
  traffic(20, 8);
  wait_idle();
endtask

task automatic test_nak_scrub_replay();
  start();
  scrub.req = 1'b1;
  partner_ack_delay(100_000);
  traffic(30, 32, 1'b0);
  wait_first(30);
  for (int n = 0; n < 6; n++) begin
    upset_all_words(1'b0);
    inject_acknak(1'b1, last_ack_seq);
    repeat (40 + 17 * n) @(posedge clk);
  end
  partner_ack_delay(-1);
  wait_idle();
  scrub.req = 1'b0;
  expect_no(ERR_UNCORR_INTERNAL);
  if (tlps_nullified != 0) fail("nullified during scrub");
endtask

task automatic test_unacked_limit();
  int stalled;
  int most;
  partner_credits(0, 0, 0, 0, 0, 0);
  start();
  partner_ack_delay(100_000);
  writes(40, 128);
  fill_window(3000, stalled, most);
  if (stalled < 1000) fail($sformatf("new tlps waited %0d cycles for buffer room", stalled));
  if (most > RAM_WORDS) fail($sformatf("%0d words of tlps held in a buffer of 256", most));
  if (most < RAM_WORDS / 2) fail($sformatf("only %0d words were ever held", most));
  expect_no(ERR_REPLAY_TIMEOUT);
  partner_ack_delay(-1);
  wait_idle(400_000);
  if (partner_delivered != 40) fail("not every tlp was delivered");
endtask

task automatic test_dllp_priority();
  longint accepted_at[$];
  start();
  fork
    forever begin
      @(posedge clk);
      if (rx_tlp.valid && rx_tlp.eop && rx_tlp.good) accepted_at.push_back(cycle);
      if (tx_valid && tx_ready && tx_sop && tx_type == PKT_DLLP &&
            (tx_data[7:0] == DLLP_ACK || tx_data[7:0] == DLLP_NAK)) begin
        accepted_at.delete();
      end
      if (accepted_at.size() != 0 &&
            cycle - accepted_at[0] > ACK_LIMIT_GEN3_X4_512 + LONGEST_PACKET_CYCLES + 8) begin
        fail("ack held back past its latency limit");
        accepted_at.delete();
      end
    end
  join_none
  traffic(300, 128);
  wait_idle();
  disable fork;
endtask

// The link-down drop is reported whole in the second cycle after the cause (link_up
// low or the port contained). The bench then holds the port reset flush for the
// shortest sequence that containment can run, and the count must be complete at its end.
localparam int DROP_REPORT_CYCLES = 2;
localparam int SHORTEST_SEQUENCE_CYCLES = 70;
localparam int DROP_QUIET_CYCLES = 300;

task automatic check_drop(longint cause_at, int expected, string cause);
  while (cycle < cause_at + SHORTEST_SEQUENCE_CYCLES) @(posedge clk);
  if (discard_count != expected) begin
    fail($sformatf("%0d replay discards at the end of the %s sequence, expected %0d",
                   discard_count, cause, expected));
  end
  if (drop_reports != (expected != 0 ? 1 : 0))
    fail($sformatf("%0d drop reports for %0d tlps at %s", drop_reports, expected, cause));
  if (expected != 0 && last_discard_cycle - cause_at != DROP_REPORT_CYCLES) begin
    fail($sformatf("drop reported %0d cycles after %s, expected %0d",
                   last_discard_cycle - cause_at, cause, DROP_REPORT_CYCLES));
  end
  repeat (DROP_QUIET_CYCLES) @(posedge clk);
  if (discard_count != expected || drop_reports > 1)
    fail($sformatf("replay discards still counted after the %s sequence", cause));
endtask

// Link down with the partner's acks withheld and no new tlp able to start, so the
// unacknowledged count is exact.
task automatic link_down_counted(int expected);
  longint down_at;
  discard_count = 0;
  drop_reports  = 0;
  flushing      = 1'b1;
  phy_pull_down();
  while (link_up) @(posedge clk);
  @(posedge clk);
  down_at = link_down_at;
  if (unacked_at_down != expected)
    fail($sformatf("%0d tlps unacknowledged at link down, expected %0d", unacked_at_down, expected));
  check_drop(down_at, expected, "link down");
  flushing = 1'b0;
  drop_expectations();
  reset_advertised();
  phy_release_down();
  wait_active();
  partner_ack_delay(-1);
  traffic(20, 8);
  wait_idle();
endtask

// the egress offers nothing new, and a tlp it has started stays waiting for room
function automatic void stop_egress();
  gen_q.delete();
  egress_q.delete();
  egress_nullify_q.delete();
endfunction

task automatic test_link_down_none();
  start();
  traffic(60, 32);
  wait_idle();
  link_down_counted(0);
endtask

task automatic test_link_down_one();
  start();
  traffic(20, 16);
  wait_idle();
  partner_ack_delay(ACK_NEVER);
  writes(1, 4);
  wait_first(21);
  repeat (40) @(posedge clk);
  link_down_counted(1);
endtask

// Acks of one tlp at a time fill the buffer with one-word packets, and the link
// goes down well inside the replay timer after the last of them.
task automatic test_link_down_many();
  int stalled;
  int most;
  partner_credits(0, 0, 0, 0, 0, 0);
  start();
  partner_ack_delay(ACK_NEVER);
  writes(300, 1);
  fill_window(3000, stalled, most);
  stop_egress();
  repeat (40) @(posedge clk);
  $display("link_down_many: %0d tlps unacknowledged", unacked_now());
  if (unacked_now() <= 200) fail($sformatf("only %0d tlps unacknowledged", unacked_now()));
  expect_no(ERR_REPLAY_TIMEOUT);
  link_down_counted(unacked_now());
endtask

// Acks may be in flight when the link falls, so the count is known to within the
// two that the partner can send in the last cycles.
task automatic test_link_down_replay();
  int expected;
  start();
  partner_ack_delay(700);
  traffic(60, 32, 1'b0);
  wait (err_count[ERR_REPLAY_TIMEOUT] != 0);
  repeat (5) @(posedge clk);
  if (!u_dll.u_replay.replay_active_q) fail("no replay running at link down");
  discard_count = 0;
  drop_reports  = 0;
  phy_pull_down();
  while (link_up) @(posedge clk);
  @(posedge clk);
  repeat (SHORTEST_SEQUENCE_CYCLES) @(posedge clk);
  expected = unacked_at_down;
  if (discard_count < expected - 2 || discard_count > expected || expected == 0) begin
    fail($sformatf("%0d replay discards, about %0d expected", discard_count, expected));
  end
  if (drop_reports != 1) fail($sformatf("%0d drop reports, expected 1", drop_reports));
  if (last_discard_cycle - link_down_at != DROP_REPORT_CYCLES)
    fail($sformatf("drop reported %0d cycles after link down", last_discard_cycle - link_down_at));
  if (err_count[ERR_SURPRISE_DOWN] != 1) fail("surprise down not raised");
  drop_expectations();
  reset_advertised();
  phy_release_down();
  wait_active();
  partner_ack_delay(-1);
  traffic(40, 8);
  wait_idle();
  if (sent_q.size() == 0 && next_new_seq != 40) fail("sequence numbers did not restart at 0");
endtask

task automatic test_ack_mid_replay();
  start();
  partner_ack_delay(100_000);
  traffic(24, 64, 1'b0);
  wait_first(24);
  repeat (10) @(posedge clk);
  for (int n = 0; n < 4; n++) begin
    inject_acknak(1'b1, last_ack_seq);
    repeat (20 + 7 * n) @(posedge clk);
    inject_acknak(1'b0, ack_ahead(2));
    repeat (15) @(posedge clk);
    inject_acknak(1'b0, ack_ahead(1 + n));
    repeat (25) @(posedge clk);
  end
  partner_ack_delay(-1);
  wait_idle();
  if (tlps_replayed == 0) fail("no replay");
  expect_no(ERR_DL_PROTOCOL);
  expect_no(ERR_UNCORR_INTERNAL);
endtask

task automatic test_scrub_race();
  start();
  scrub.req = 1'b1;
  traffic(400, 32);
  for (int n = 0; n < 8; n++) begin
    repeat (300) @(posedge clk);
    upset_all_words(1'b0);
  end
  wait_idle();
  scrub.req = 1'b0;
  expect_no(ERR_UNCORR_INTERNAL);
  if (tlps_nullified != 0) fail("nullified after scrub write-backs");
  if (wk_lp_pkg::lp[PORT].naks_sent != 0) fail("partner received a damaged tlp");
endtask

task automatic test_replay_backpressure();
  start();
  partner_ack_delay(100_000);
  traffic(16, 64, 1'b0);
  wait_first(16);
  inject_acknak(1'b1, last_ack_seq);
  repeat (6) @(posedge clk);
  phy_retrain(RATE_GEN3, WIDTH_X4);
  repeat (200) @(posedge clk);
  phy_retrain(RATE_GEN1, WIDTH_X1);
  partner_ack_delay(-1);
  wait_idle();
  if (tlps_replayed == 0) fail("no replay under back-pressure");
  expect_no(ERR_DL_PROTOCOL);
endtask

task automatic test_buffer_full();
  int stalled;
  int most;
  partner_credits(0, 0, 0, 0, 0, 0);
  start();
  partner_ack_delay(100_000);
  writes(300, 1, 3);
  fill_window(4000, stalled, most);
  if (stalled < 1000) fail($sformatf("new tlps waited %0d cycles for buffer room", stalled));
  if (most > RAM_WORDS) fail($sformatf("%0d words of tlps held in a buffer of 256", most));
  if (most < RAM_WORDS / 2) fail($sformatf("only %0d words were ever held", most));
  expect_no(ERR_REPLAY_TIMEOUT);
  partner_ack_delay(-1);
  wait_idle(400_000);
  if (partner_delivered != 300) fail("not every tlp was delivered");
endtask

// a new tlp needs 18 free words, wherever the word pointers stand when the buffer fills
task automatic test_buffer_full_wrap();
  localparam int START_WORDS = 18;
  int stalled;
  int most;
  partner_credits(0, 0, 0, 0, 0, 0);
  start();

  // fifty acknowledged one-word packets leave both pointers at word 50
  writes(50, 1);
  wait_idle(400_000);

  partner_ack_delay(100_000);
  writes(300, 1, 3);
  fill_window(4000, stalled, most);
  $display("buffer_full_wrap: at most %0d words held", most);
  if (stalled < 1000) fail($sformatf("new tlps waited %0d cycles for buffer room", stalled));
  if (most >= RAM_WORDS) fail($sformatf("%0d words of tlps held in a buffer of 256", most));
  if (most <= RAM_WORDS - START_WORDS) begin
    fail($sformatf(
         "only %0d words were held, a tlp may start with %0d words free", most, START_WORDS));
  end
  expect_no(ERR_REPLAY_TIMEOUT);
  partner_ack_delay(-1);
  wait_idle(400_000);
  if (partner_delivered != 350) fail("not every tlp was delivered");
endtask

task automatic test_contain_mid_replay();
  int expected;
  start();
  partner_ack_delay(700);
  traffic(60, 32, 1'b0);
  wait (err_count[ERR_REPLAY_TIMEOUT] != 0);
  partner_ack_delay(ACK_NEVER);
  stop_egress();
  repeat (40) @(posedge clk);
  if (!u_dll.u_replay.replay_active_q) fail("no replay running at containment");
  expected = unacked_now();
  discard_count = 0;
  drop_reports = 0;
  contained = 1'b1;
  repeat (3) @(posedge clk);
  if (!link_disable) fail("link_disable not raised by containment");
  check_drop(contained_at, expected, "containment");
  if (expected == 0) fail("no tlp unacknowledged at containment");
  expect_no(ERR_SURPRISE_DOWN);
  drop_expectations();
  reset_advertised();
  contained = 1'b0;
  wait_active();
  partner_ack_delay(-1);
  traffic(40, 8);
  wait_idle();
endtask

task automatic test_retrain_width();
  start();
  traffic(150, 32);
  repeat (300) @(posedge clk);
  phy_retrain(RATE_GEN2, WIDTH_X2);
  traffic(150, 32);
  wait_idle();
  if (cfg.width != WIDTH_X2 || cfg.rate != RATE_GEN2)
    fail("link status did not follow the retrain");
endtask

task automatic test_reset_mid();
  int early;
  start();
  traffic(200, 32);
  repeat (700) @(posedge clk);
  rst_n <= 1'b0;
  drop_expectations();
  reset_advertised();
  egress_eager = 1'b1;
  send_block(make_tlp(0, 4, 1));
  repeat (3) @(posedge clk);

  // a tlp that the partner finished in the reset cycle was sent before the reset
  wk_lp_pkg::lp[PORT].rx_q.delete();
  rst_n <= 1'b1;
  phy_train(RATE_GEN3, WIDTH_X4);
  early = 0;
  while (!fc.init_done) begin
    @(posedge clk);
    if (tx_tlp.valid) early++;
    if (!fc.init_done && tx_tlp.valid && tx_tlp.ready) fail("tlp taken before DL_Active");
    if (!fc.init_done && tx_valid && tx_type == PKT_TLP) fail("tlp sent before DL_Active");
  end
  if (early == 0) fail("the first tlp after reset was not offered early");
  egress_eager = 1'b0;
  wait_active();
  traffic(50, 16);
  wait_idle();
endtask

// a block reset that cuts a tlp packet short, and link_disable around it, counted in the
// clock edges after the first edge at which the block's reset is sampled high
bit     cut_armed = 1'b0;
bit     tx_open = 1'b0;
bit     open_at_reset = 1'b0;
bit     in_block_reset = 1'b0;
int     low_in_reset = 0;
int     sent_in_reset = 0;
longint release_edge = -1;
longint enable_edge = -1;

always @(posedge clk) begin
  if (tx_valid && tx_ready && tx_type == PKT_TLP) tx_open = !tx_eop;
  if (cut_armed && tx_valid && tx_ready && tx_sop && !tx_eop && tx_type == PKT_TLP) begin
    block_reset <= 1'b1;
    cut_armed = 1'b0;
  end

  if (!dll_rst_n) begin
    if (!in_block_reset) open_at_reset = tx_open;
    if (in_block_reset && !link_disable) low_in_reset++;
    if (in_block_reset && tx_valid) sent_in_reset++;
    tx_open = 1'b0;
  end else if (in_block_reset) begin
    release_edge = cycle;
    enable_edge  = -1;
  end else if (release_edge >= 0 && enable_edge < 0 && !link_disable) begin
    enable_edge = cycle;
  end
  in_block_reset = !dll_rst_n;
end

task automatic test_reset_partner_active();
  int downs;
  int waited;
  start();
  writes(200, 16, 4);
  for (int i = 0; i < 60; i++) send_partner(random_tlp(i, 16));
  repeat (400) @(posedge clk);
  if (!wk_lp_pkg::lp[PORT].dl_active) fail("partner not in DL_Active before the reset");
  downs = wk_lp_pkg::lp[PORT].link_downs;

  // block reset alone, starting inside a transmitted tlp
  cut_armed = 1'b1;
  wait (block_reset);
  repeat (4) @(posedge clk);
  block_reset <= 1'b0;
  repeat (20) @(posedge clk);
  drop_expectations();
  reset_advertised();

  waited = 0;
  while (!(fc.init_done && wk_lp_pkg::lp[PORT].dl_active)) begin
    @(posedge clk);
    if (++waited > LINK_HOLD_CYCLES + 5000) break;
  end
  if (!open_at_reset) fail("no tlp packet was open when the reset began");
  if (low_in_reset != 0) fail($sformatf("link_disable low in %0d cycles of reset", low_in_reset));
  if (sent_in_reset != 0) fail($sformatf("tx_valid high in %0d cycles of reset", sent_in_reset));
  if (enable_edge < 0) fail("link_disable stayed high");
  else if (enable_edge - release_edge != longint'(LINK_HOLD_CYCLES) + 1)
    fail($sformatf(
         "link_disable high for %0d cycles after reset, expected %0d",
         enable_edge - release_edge - 1,
         LINK_HOLD_CYCLES
         ));
  if (wk_lp_pkg::lp[PORT].link_downs != downs + 1)
    fail($sformatf("partner's link went down %0d times", wk_lp_pkg::lp[PORT].link_downs - downs));
  expect_no(ERR_SURPRISE_DOWN);
  $display("link_disable high for %0d cycles after reset, DL_Active again %0d cycles after it",
           enable_edge - release_edge - 1, cycle - release_edge);
  if (!(fc.init_done && wk_lp_pkg::lp[PORT].dl_active)) begin
    fail("link did not return to DL_Active after the block reset");
    return;
  end

  // traffic both ways on the new link, from sequence number 0
  traffic(60, 16);
  wait_idle();
  if (sent_q.size() == 0 && next_new_seq != 60) fail("sequence numbers did not restart at 0");
endtask

initial begin
  string test;
  wk_lp_pkg::create_link_models();
  wk_lp_pkg::lp[PORT].train = 1'b0;
  partner_ack_delay(-1);
  if (!$value$plusargs("test=%s", test)) test = "traffic";
  clear_counts();
  case (test)
    "traffic": test_traffic();
    "fc_init": test_fc_init();
    "rx_bad_lcrc": test_rx_bad_lcrc();
    "rx_duplicate": test_rx_duplicate();
    "rx_nullified": test_rx_nullified();
    "egress_nullify": test_egress_nullify();
    "nak_ackd_seq": test_nak_ackd_seq();
    "ack_repeat": test_ack_repeat();
    "acknak_invalid": test_acknak_invalid();
    "seq_wrap_replay": test_seq_wrap_replay();
    "nak_mid_replay": test_nak_mid_replay();
    "nak_storm": test_nak_storm();
    "dllp_drop_dup": test_dllp_drop_dup();
    "replay_timeout": test_replay_timeout();
    "replay_sbe": test_replay_sbe();
    "replay_dbe": test_replay_dbe();
    "replay_dbe_tail": test_replay_dbe_tail();
    "replay_dbe_split_lcrc": test_replay_dbe_split_lcrc();
    "nak_scrub_replay": test_nak_scrub_replay();
    "unacked_limit": test_unacked_limit();
    "dllp_priority": test_dllp_priority();
    "link_down_replay": test_link_down_replay();
    "link_down_none": test_link_down_none();
    "link_down_one": test_link_down_one();
    "link_down_many": test_link_down_many();
    "ack_mid_replay": test_ack_mid_replay();
    "scrub_race": test_scrub_race();
    "replay_backpressure": test_replay_backpressure();
    "buffer_full": test_buffer_full();
    "buffer_full_wrap": test_buffer_full_wrap();
    "contain_mid_replay": test_contain_mid_replay();
    "retrain_width": test_retrain_width();
    "reset_mid": test_reset_mid();
    "reset_partner_active": test_reset_partner_active();
    "tx_latency": test_tx_latency();
    "tx_stream": test_tx_stream();
    "rx_latency": test_rx_latency();
    "rx_short_stream": test_rx_short_stream();
    "egress_gaps": test_egress_gaps();
    "rx_hold_catch_up": test_rx_hold_catch_up();
    "rx_hold_overflow": test_rx_hold_overflow();
    default: fail($sformatf("unknown test %s", test));
  endcase
  finish();
end
