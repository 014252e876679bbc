// error count of the test
int errors = 0;

// link packets, with the crcs of the link partner models
function automatic bit [31:0] lcrc(bytes_t bytes);
  return wk_tb_pkg::crc32(bytes, 0, bytes.size());
endfunction

function automatic bit [15:0] dllp_crc(bytes_t bytes);
  return wk_tb_pkg::crc16(bytes, 4);
endfunction

function automatic bytes_t ack_nak(bit [7:0] kind, bit [11:0] seq);
  return '{kind, 8'h00, {4'h0, seq[11:8]}, seq[7:0]};
endfunction

function automatic bytes_t dllp_packet(bytes_t dllp);
  return wk_tb_pkg::dllp_packet({dllp[0], dllp[1], dllp[2], dllp[3]}, 1'b0);
endfunction

function automatic bit [11:0] seq_add(bit [11:0] seq, int count);
  return 12'((int'(seq) + count + SEQ_SPACE) % SEQ_SPACE);
endfunction

function automatic int seq_distance(bit [11:0] from, bit [11:0] to);
  return (int'(to) - int'(from) + SEQ_SPACE) % SEQ_SPACE;
endfunction

// credit class from fmt and type: 0 posted, 1 non-posted, 2 completion
function automatic int tlp_class(bytes_t tlp);
  if (tlp[0][4:3] == 2'b10) return 0;
  if (tlp[0][4:1] == 4'b0101) return 2;
  if (tlp[0][4:0] == 5'h00 && tlp[0][6]) return 0;
  return 1;
endfunction

function automatic int tlp_data_credits(bytes_t tlp);
  int length = int'({tlp[2][1:0], tlp[3]});
  if (!tlp[0][6]) return 0;
  return ((length == 0 ? 1024 : length) + 3) / 4;
endfunction

function automatic void fail(string message);
  errors++;
  $display("ERROR %0d: %s", cycle, message);
endfunction

// configuration of the port
initial begin
  cfg.mem_base       = '0;
  cfg.mem_limit      = '0;
  cfg.pref_base      = '0;
  cfg.pref_limit     = '0;
  cfg.sec_bus        = '0;
  cfg.sub_bus        = '0;
  cfg.mem_enable     = 1'b0;
  cfg.bus_master     = 1'b1;
  cfg.hot_reset      = 1'b0;
  cfg.mps            = MPS_512;
  cfg.rcb_128        = 1'b0;
  cfg.ido_req_en     = 1'b0;
  cfg.ido_cpl_en     = 1'b0;
  cfg.link_disable   = 1'b0;
  cfg.retrain        = 1'b0;
  cfg.err_mask       = '0;
  cfg.err_contain_en = '0;
  contained          = 1'b0;
  flushing           = 1'b0;
  scrub.req          = 1'b0;
  rx_tlp.ready       = 1'b1;
end

// dllps injected between the partner's packets
bytes_t inject_q[$];
logic phy_open_q;
logic inject_fire;
logic [BEAT_W-1:0] inject_beat;

always_ff @(posedge clk) begin
  if (!rst_n) phy_open_q <= 1'b0;
  else if (phy_rx_valid) phy_open_q <= !phy_rx_eop;
end

always_comb begin
  inject_beat = '0;
  if (inject_q.size() != 0) begin
    for (int k = 0; k < inject_q[0].size(); k++) inject_beat[8*k+:8] = inject_q[0][k];
  end
end

assign inject_fire = inject_q.size() != 0 && !phy_rx_valid && !phy_open_q && link_up;
assign rx_valid    = phy_rx_valid || inject_fire;
assign rx_data     = inject_fire ? inject_beat : phy_rx_data;
assign rx_sop      = inject_fire || phy_rx_sop;
assign rx_eop      = inject_fire || phy_rx_eop;
assign rx_type     = inject_fire ? PKT_DLLP : phy_rx_type;
assign rx_nbytes   = inject_fire ? NBYTES_W'(inject_q[0].size()) : phy_rx_nbytes;

initial
  forever begin
    @(posedge clk);
    if (inject_fire) void'(inject_q.pop_front());
  end

task automatic inject_acknak(bit nak, bit [11:0] seq);
  inject_q.push_back(dllp_packet(ack_nak(nak ? DLLP_NAK : DLLP_ACK, seq)));
  wait (inject_q.size() == 0);
endtask

// tlps
function automatic bytes_t make_tlp(int kind, int dwords, int tag);
  bytes_t t;
  int header;
  header = 12;
  t = {};
  for (int i = 0; i < header; i++) t.push_back(8'($urandom));
  t[1] = 8'h00;
  t[2] = {6'b0, 2'(dwords >> 8)};
  t[3] = 8'(dwords);
  t[6] = 8'(tag);
  case (kind)
    0: begin
      t[0] = 8'h40;
      for (int i = 0; i < 4 * dwords; i++) t.push_back(8'($urandom));
    end
    1: t[0] = 8'h00;
    default: begin
      t[0] = 8'h4a;
      for (int i = 0; i < 4 * dwords; i++) t.push_back(8'($urandom));
    end
  endcase
  return t;
endfunction

function automatic bytes_t random_tlp(int tag, int max_dwords);
  int kind;
  int dwords;
  kind   = $urandom_range(2);
  dwords = $urandom_range(max_dwords, 1);
  if ($urandom_range(3) == 0) dwords = 1;
  return make_tlp(kind, dwords, tag);
endfunction

function automatic string show(bytes_t b);
  string s;
  s = $sformatf("%0d bytes:", b.size());
  for (int i = 0; i < b.size() && i < 24; i++) s = {s, $sformatf(" %02x", b[i])};
  return s;
endfunction

// egress side of the block, whole tlps with valid bubbles and credit checks
bytes_t egress_q                  [$];
bit     egress_nullify_q          [$];
bytes_t expect_partner_q          [$];
int     egress_bubble_percent = 0;
bit     egress_eager = 1'b0;
int     egress_sent = 0;
bytes_t egress_tlp;
int     egress_index;
int     egress_words_q            [$];
bit     egress_busy;
bit     egress_nullify;
int     lim_hdr                   [3];
int     lim_data                  [3];
bit     lim_hdr_inf               [3];
bit     lim_data_inf              [3];
bit     lim_seen                  [3];
int     used_hdr                  [3];
int     used_data                 [3];

initial
  forever begin
    @(posedge clk);
    for (int c = 0; c < 3; c++) begin
      if (rst_n && fc.lim_valid[c]) begin
        if (!lim_seen[c]) begin
          lim_hdr_inf[c]  = fc.lim_hdr_inf[c];
          lim_data_inf[c] = fc.lim_data_inf[c];
        end
        lim_seen[c] = 1'b1;
        lim_hdr[c]  = int'(fc.lim_hdr[c]);
        lim_data[c] = int'(fc.lim_data[c]);
      end
    end
  end

task automatic forget_limits();
  for (int c = 0; c < 3; c++) begin
    lim_seen[c]  = 1'b0;
    used_hdr[c]  = 0;
    used_data[c] = 0;
  end
endtask

function automatic bit egress_credits_ok(bytes_t t);
  int c;
  int need;
  c = tlp_class(t);
  need = tlp_data_credits(t);
  if (!lim_seen[c]) return 1'b0;
  if (!lim_hdr_inf[c] && ((lim_hdr[c] - used_hdr[c] - 1) % 256 + 256) % 256 >= 128) return 1'b0;
  if (!lim_data_inf[c] && ((lim_data[c] - used_data[c] - need) % 4096 + 4096) % 4096 >= 2048) begin
    return 1'b0;
  end
  return 1'b1;
endfunction

initial begin
  tx_tlp.valid = 1'b0;
  tx_tlp.good = 1'b1;
  tx_tlp.meta = '0;
  tx_tlp.nullify = 1'b0;
  egress_busy = 1'b0;
end

initial
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      tx_tlp.valid <= 1'b0;
      egress_busy = 1'b0;
    end else begin
      if (tx_tlp.valid && tx_tlp.ready) begin
        egress_index += BEAT_BYTES;
        if (tx_tlp.eop) egress_busy = 1'b0;
      end
      if (!(tx_tlp.valid && !tx_tlp.ready)) begin
        if (!egress_busy && egress_q.size() != 0 &&
            (egress_eager || (fc.init_done && egress_credits_ok(
                egress_q[0]
            )))) begin
          egress_tlp = egress_q.pop_front();
          egress_nullify = egress_nullify_q.pop_front();
          egress_index = 0;
          egress_words_q.push_back((egress_tlp.size() + 6 + 31) / 32);
          egress_busy = 1'b1;
          if (!egress_nullify) begin
            used_hdr[tlp_class(egress_tlp)] += 1;
            used_data[tlp_class(egress_tlp)] += tlp_data_credits(egress_tlp);
            expect_partner_q.push_back(egress_tlp);
            egress_sent++;
          end
        end
        if (egress_busy && $urandom_range(99) >= egress_bubble_percent) begin
          logic [BEAT_W-1:0] beat;
          int count;
          beat  = '0;
          count = egress_tlp.size() - egress_index;
          if (count > BEAT_BYTES) count = BEAT_BYTES;
          for (int k = 0; k < count; k++) beat[8*k+:8] = egress_tlp[egress_index+k];
          tx_tlp.valid   <= 1'b1;
          tx_tlp.data    <= beat;
          tx_tlp.sop     <= egress_index == 0;
          tx_tlp.eop     <= egress_index + BEAT_BYTES >= egress_tlp.size();
          tx_tlp.nbytes  <= NBYTES_W'(count);
          tx_tlp.nullify <= egress_nullify && egress_index + BEAT_BYTES >= egress_tlp.size();
        end else begin
          tx_tlp.valid <= 1'b0;
        end
      end
    end
  end

function automatic void send_block(bytes_t t, bit nullify = 1'b0);
  egress_q.push_back(t);
  egress_nullify_q.push_back(nullify);
endfunction

// credits the partner advertises, 0 for infinite, taken at the next link initialization
function automatic void partner_credits(int ph, int pd, int nph, int npd, int cplh, int cpld);
  wk_lp_pkg::lp[PORT].adv_hdr  = '{ph, nph, cplh};
  wk_lp_pkg::lp[PORT].adv_data = '{pd, npd, cpld};
endfunction

// Cycles from the first accepted tlp to the partner's ack, and no wait past a
// new setting. A delay of ACK_NEVER or more withholds every ack, duplicates'
// included, so the block's replay timer cannot get them acknowledged.
localparam int PARTNER_ACK_CYCLES = 32;
localparam int ACK_NEVER = 100_000;

function automatic void partner_ack_delay(int delay);
  wk_lp_pkg::lp[PORT].hold_acks = delay >= ACK_NEVER;
  wk_lp_pkg::lp[PORT].ack_delay = delay < 0 ? PARTNER_ACK_CYCLES : delay;
  if (u_partner.ack_timer > wk_lp_pkg::lp[PORT].ack_delay) begin
    u_partner.ack_timer = wk_lp_pkg::lp[PORT].ack_delay;
  end
endfunction

function automatic void partner_clear_faults();
  wk_lp_pkg::lp[PORT].corrupt_tx_pct = 0;
  wk_lp_pkg::lp[PORT].nullify_tx_pct = 0;
  wk_lp_pkg::lp[PORT].drop_dllp_pct  = 0;
  wk_lp_pkg::lp[PORT].dup_dllp_pct   = 0;
  wk_lp_pkg::lp[PORT].bad_dllp_pct   = 0;
endfunction

function automatic bit partner_idle();
  return wk_lp_pkg::lp[PORT].tx_q.size() == 0 && wk_lp_pkg::lp[PORT].to_block.size() == 0 &&
      wk_lp_pkg::lp[PORT].from_block.size() == 0 && !wk_lp_pkg::lp[PORT].tx_busy && u_partner.unacked.size() == 0 &&
      u_partner.replay_pos < 0 && !u_partner.ack_pending && !u_partner.ack_due &&
      !u_partner.nak_due;
endfunction

// tlps the partner received, compared in order
int partner_delivered = 0;

initial
  forever begin
    @(posedge clk);
    while (rst_n && wk_lp_pkg::lp[PORT] != null && wk_lp_pkg::lp[PORT].rx_q.size() != 0) begin
      wk_tb_pkg::wk_tlp tlp;
      bytes_t got;
      tlp = wk_lp_pkg::lp[PORT].rx_q.pop_front();
      got = {};
      foreach (tlp.b[i]) got.push_back(tlp.b[i]);
      if (expect_partner_q.size() == 0) begin
        fail($sformatf("partner received an unexpected tlp, %s", show(got)));
      end else if (got != expect_partner_q[0]) begin
        fail($sformatf("partner received %s, expected %s", show(got), show(expect_partner_q[0])));
        void'(expect_partner_q.pop_front());
      end else begin
        void'(expect_partner_q.pop_front());
        partner_delivered++;
      end
    end
  end

// partner transaction layer sends, in order
bytes_t expect_block_q[$];

function automatic void send_partner(bytes_t t);
  wk_tb_pkg::wk_tlp tlp;
  tlp = new();
  foreach (t[i]) tlp.b.push_back(t[i]);
  wk_lp_pkg::lp[PORT].tx_q.push_back(tlp);
  expect_block_q.push_back(t);
endfunction

// stream toward the ingress, compared in order, with credits returned to the partner
bytes_t       block_rx_tlp;
int           block_delivered = 0;
int           block_dropped = 0;
int           adv_delay = 4;
int           alloc_hdr           [3];
int           alloc_data          [3];
bit     [2:0] update_q            [$];
int           update_due_q        [$];

task automatic reset_advertised();
  alloc_hdr  = '{ADV_PH, ADV_NPH, ADV_CPLH};
  alloc_data = '{ADV_PD, ADV_NPD, ADV_CPLD};
  update_q.delete();
  update_due_q.delete();
endtask

initial reset_advertised();

always_comb begin
  for (int c = 0; c < 3; c++) begin
    fc.adv_hdr_inf[c]  = 1'b0;
    fc.adv_data_inf[c] = 1'b0;
    fc.adv_hdr[c]      = 8'(alloc_hdr[c]);
    fc.adv_data[c]     = 12'(alloc_data[c]);
  end
end

initial
  forever begin
    @(posedge clk);
    fc.adv_update <= '0;
    if (update_due_q.size() != 0 && longint'(update_due_q[0]) <= cycle) begin
      fc.adv_update <= update_q[0];
      void'(update_q.pop_front());
      void'(update_due_q.pop_front());
    end
    if (rst_n && rx_tlp.valid) begin
      if (rx_tlp.sop) block_rx_tlp = {};
      for (int k = 0; k < int'(rx_tlp.nbytes); k++) block_rx_tlp.push_back(rx_tlp.data[8*k+:8]);
      if (rx_tlp.eop && !rx_tlp.good) block_dropped++;
      if (rx_tlp.eop && rx_tlp.good) begin
        if (expect_block_q.size() == 0) begin
          fail($sformatf("ingress got an unexpected tlp, %s", show(block_rx_tlp)));
        end else if (block_rx_tlp != expect_block_q[0]) begin
          fail($sformatf("ingress got %s, expected %s", show(block_rx_tlp), show(expect_block_q[0])
               ));
          void'(expect_block_q.pop_front());
        end else begin
          int c;
          void'(expect_block_q.pop_front());
          block_delivered++;
          c = tlp_class(block_rx_tlp);
          alloc_hdr[c] = (alloc_hdr[c] + 1) % 256;
          alloc_data[c] = (alloc_data[c] + tlp_data_credits(block_rx_tlp)) % 4096;
          update_q.push_back(3'b001 << c);
          update_due_q.push_back(int'(cycle) + adv_delay);
        end
      end
    end
  end

// packets the block transmits: each replay must repeat the first transmission bit for bit
typedef struct {
  bit [11:0] seq;
  bytes_t    bytes;
} sent_t;

sent_t        sent_q                 [$];
bit    [11:0] last_ack_seq = 12'hfff;
int           egress_committed = 0;
int           egress_withdrawn = 0;
int           acked_total = 0;
int           committed_words_q      [$];
int           first_replay_seq = -1;
int           bad_dllps_seen = 0;
int           unacked_at_down = -1;

// unacknowledged tlps when the link falls, the replay discards to expect
initial
  forever begin
    @(negedge link_up);
    unacked_at_down = egress_committed - acked_total;
  end

// tlps committed and not yet acknowledged at the receive port
function automatic int unacked_now();
  return egress_committed - acked_total;
endfunction

// an ack k ahead of the last one, never past the newest transmitted tlp
function automatic bit [11:0] ack_ahead(int k);
  int span;
  span = seq_distance(last_ack_seq, seq_add(next_new_seq, -1));
  return seq_add(last_ack_seq, (k < span) ? k : span);
endfunction

initial
  forever begin
    @(posedge clk);
    if (rst_n && tx_tlp.valid && tx_tlp.ready && tx_tlp.eop) begin
      int words;
      words = egress_words_q.size() != 0 ? egress_words_q.pop_front() : 0;
      if (tx_tlp.nullify) begin
        egress_withdrawn++;
      end else begin
        egress_committed++;
        committed_words_q.push_back(words);
      end
    end
  end

bytes_t        tx_packet;
bit     [11:0] next_new_seq = 0;
int            tlps_first = 0;
int            tlps_replayed = 0;
int            tlps_nullified = 0;
int            lcrc_complemented = 0;
int            tlps_skipped = 0;
int            acks_sent = 0;
int            naks_sent = 0;
int            updates_sent = 0;
int            init_fc_sent = 0;
bit            check_replays = 1'b1;

function automatic int find_sent(bit [11:0] seq);
  foreach (sent_q[i]) if (sent_q[i].seq == seq) return i;
  return -1;
endfunction

initial
  forever begin
    @(posedge clk);
    if (!rst_n || !link_up) begin
      tx_packet = {};
    end else if (tx_valid && tx_ready) begin
      if (tx_sop) tx_packet = {};
      for (int k = 0; k < int'(tx_nbytes); k++) tx_packet.push_back(tx_data[8*k+:8]);
      if (tx_eop && tx_type == PKT_DLLP) begin
        bytes_t d;
        d = tx_packet[0:3];
        if (tx_packet.size() != 6 || dllp_crc(d) != {tx_packet[5], tx_packet[4]}) begin
          fail($sformatf("block sent a bad dllp, %s", show(tx_packet)));
        end
        case (d[0])
          DLLP_ACK: acks_sent++;
          DLLP_NAK: naks_sent++;
          default: begin
            if ((d[0] & 8'hc0) == 8'h80) updates_sent++;
            else init_fc_sent++;
          end
        endcase
      end
      if (tx_eop && tx_type == PKT_TLP) begin
        bit [11:0] seq;
        int index;
        seq   = {tx_packet[0][3:0], tx_packet[1]};
        index = find_sent(seq);
        if (tx_nullify) begin
          tlps_nullified++;

          // the rule holds for whole packets, a packet cut short carries no lcrc
          if (tx_packet.size() >= 18 && lcrc(
                  tx_packet[0:tx_packet.size()-5]
              ) == {tx_packet[tx_packet.size()-1], tx_packet[tx_packet.size()-2],
                    tx_packet[tx_packet.size()-3], tx_packet[tx_packet.size()-4]}) begin
            fail($sformatf("nullified tlp %0d sent with a good lcrc", seq));
          end
          if (tx_packet.size() >= 18 && ~lcrc(
                  tx_packet[0:tx_packet.size()-5]
              ) == {tx_packet[tx_packet.size()-1], tx_packet[tx_packet.size()-2],
                    tx_packet[tx_packet.size()-3], tx_packet[tx_packet.size()-4]}) begin
            lcrc_complemented++;
          end
        end else if (tx_packet.size() < 18 || lcrc(
                tx_packet[0:tx_packet.size()-5]
            ) != {tx_packet[tx_packet.size()-1], tx_packet[tx_packet.size()-2],
                  tx_packet[tx_packet.size()-3], tx_packet[tx_packet.size()-4]}) begin
          fail($sformatf("block sent a tlp with a bad lcrc, %s", show(tx_packet)));
        end else if (index >= 0) begin
          if (tlps_replayed == 0) first_replay_seq = int'(seq);
          tlps_replayed++;
          if (check_replays && sent_q[index].bytes != tx_packet) begin
            fail($sformatf(
                 "replay of %0d differs: %s against %s",
                 seq,
                 show(
                     tx_packet
                 ),
                 show(
                     sent_q[index].bytes
                 )
                 ));
          end
        end else if (seq_distance(next_new_seq, seq) < 2048) begin
          // numbers skipped here went out cut short and come later from the buffer
          if (seq != next_new_seq) tlps_skipped += seq_distance(next_new_seq, seq);
          sent_q.push_back('{seq, tx_packet});
          next_new_seq = seq_add(seq, 1);
          tlps_first++;
        end else if (seq_distance(
                last_ack_seq, seq
            ) < seq_distance(
                last_ack_seq, next_new_seq
            )) begin
          // first whole transmission of a tlp that was cut short, kept in sequence order
          int at;
          at = sent_q.size();
          foreach (sent_q[i]) begin
            if (at == sent_q.size() && seq_distance(
                    last_ack_seq, sent_q[i].seq
                ) > seq_distance(
                    last_ack_seq, seq
                )) begin
              at = i;
            end
          end
          sent_q.insert(at, '{seq, tx_packet});
          tlps_first++;
        end
      end
    end
  end

// acknowledged packets leave the record
initial
  forever begin
    @(posedge clk);
    if (rst_n && rx_valid && rx_type == PKT_DLLP && rx_sop && rx_eop && rx_nbytes == 6) begin
      bytes_t d;
      d = {};
      for (int k = 0; k < 6; k++) d.push_back(rx_data[8*k+:8]);
      if (dllp_crc(d[0:3]) != {d[5], d[4]}) bad_dllps_seen++;
      if (dllp_crc(d[0:3]) == {d[5], d[4]} && (d[0] == DLLP_ACK || d[0] == DLLP_NAK)) begin
        bit [11:0] seq;
        seq = {d[2][3:0], d[3]};
        last_ack_seq = seq;
        while (sent_q.size() != 0 && seq_distance(
            sent_q[0].seq, seq
        ) < 2048) begin
          void'(sent_q.pop_front());
          acked_total++;
          if (committed_words_q.size() != 0) void'(committed_words_q.pop_front());
        end
      end
    end
  end

task automatic forget_sent();
  sent_q.delete();
  committed_words_q.delete();
  next_new_seq = 0;
  last_ack_seq = 12'hfff;
endtask

// The receive rules of the interface specification applied to the stream the
// block is given, for the bad tlps and naks to expect from it.
int             rx_expect_bad_tlps = 0;
int             rx_expect_naks = 0;
bit      [11:0] rx_expect_seq = 0;
bit             rx_expect_nak_scheduled = 1'b0;
bytes_t         rx_stream_packet;
bit             rx_stream_open = 1'b0;
wk_pkt_e        rx_stream_type;

function automatic void rx_expect_bad();
  rx_expect_bad_tlps++;
  if (!rx_expect_nak_scheduled) rx_expect_naks++;
  rx_expect_nak_scheduled = 1'b1;
endfunction

function automatic void rx_expect_judge(bytes_t packet);
  int size;
  bit [31:0] sent;
  bit [31:0] good;
  bit [11:0] seq;
  int behind;
  size = packet.size();
  if (size < 18) begin
    rx_expect_bad();
    return;
  end
  sent = {packet[size-1], packet[size-2], packet[size-3], packet[size-4]};
  good = lcrc(packet[0:size-5]);
  if (sent == ~good) return;
  if (sent != good) begin
    rx_expect_bad();
    return;
  end
  seq = {packet[0][3:0], packet[1]};
  behind = seq_distance(seq, rx_expect_seq);
  if (seq == rx_expect_seq) begin
    rx_expect_seq = seq_add(seq, 1);
    rx_expect_nak_scheduled = 1'b0;
  end else if (behind < 1 || behind > 2048) begin
    rx_expect_bad();
  end
endfunction

initial
  forever begin
    @(posedge clk);
    if (!dll_rst_n || !link_up || link_disable) begin
      rx_expect_seq = 0;
      rx_expect_nak_scheduled = 1'b0;
      rx_stream_open = 1'b0;
    end else if (rx_valid && (fc_init2 || fc.init_done)) begin
      if (rx_sop) begin
        // a start inside an open packet drops the open one as bad
        if (rx_stream_open && rx_stream_type == PKT_TLP) rx_expect_bad();
        rx_stream_packet = {};
        rx_stream_type   = rx_type;
      end
      for (int k = 0; k < (rx_eop ? int'(rx_nbytes) : BEAT_BYTES); k++) begin
        rx_stream_packet.push_back(rx_data[8*k+:8]);
      end
      rx_stream_open = !rx_eop;
      if (rx_eop && rx_stream_type == PKT_TLP) rx_expect_judge(rx_stream_packet);
    end
  end

// error events
int err_count[NUM_ERR];
int retrain_count = 0;
int discard_count = 0;
int drop_reports = 0;
int uncorr_count = 0;
longint last_discard_cycle = 0;
longint link_down_at = -1;
longint contained_at = -1;
bit link_up_seen = 1'b0;
bit contained_seen = 1'b0;
int upset_count = 0;

initial
  forever begin
    @(posedge clk);
    if (rst_n) begin
      for (int e = 0; e < NUM_ERR; e++) if (err.event_pulse[e]) err_count[e]++;
      if (link_retrain) retrain_count++;
      if (discard.valid) uncorr_count++;
      if (discard.valid && (discard.port != PORT_W'(3) || discard.kind != wk_reg_pkg::DISCARD_UNCORR))
        fail("discard reported with the wrong kind or port");
      if (replay_drop.valid) begin
        discard_count += int'(replay_drop.count);
        drop_reports++;
        last_discard_cycle = cycle;
      end
      if (link_up_seen && !link_up) link_down_at = cycle;
      if (!contained_seen && contained) contained_at = cycle;
      link_up_seen   = link_up;
      contained_seen = contained;
      if (upset.disagree != '0) upset_count++;
    end
  end

function automatic int outstanding_words();
  int sum;
  sum = 0;
  foreach (committed_words_q[i]) sum += committed_words_q[i];
  return sum;
endfunction

function automatic void clear_counts();
  foreach (err_count[e]) err_count[e] = 0;
  retrain_count = 0;
  discard_count = 0;
  drop_reports = 0;
  uncorr_count = 0;
  upset_count = 0;
  rx_expect_bad_tlps = 0;
  rx_expect_naks = 0;
endfunction

// physical layer of the partner
function automatic void phy_train(wk_rate_e rate, wk_width_e width);
  wk_lp_pkg::lp[PORT].rate  = rate;
  wk_lp_pkg::lp[PORT].width = width;
  wk_lp_pkg::lp[PORT].train = 1'b1;
endfunction

function automatic void phy_retrain(wk_rate_e rate, wk_width_e width);
  wk_lp_pkg::lp[PORT].rate = rate;
  wk_lp_pkg::lp[PORT].width = width;
  wk_lp_pkg::lp[PORT].retrain_request = 1'b1;
endfunction

function automatic void phy_pull_down();
  wk_lp_pkg::lp[PORT].train = 1'b0;
endfunction

function automatic void phy_release_down();
  wk_lp_pkg::lp[PORT].train = 1'b1;
endfunction

// the link stays disabled for this long after reset
localparam int LINK_HOLD_CYCLES = 8192;

// bring-up and settling
task automatic start(wk_rate_e rate = RATE_GEN3, wk_width_e width = WIDTH_X4);
  forget_limits();
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  phy_train(rate, width);
  wait_active(LINK_HOLD_CYCLES + 5000);
endtask

task automatic wait_active(int limit = 5000);
  int waited;
  waited = 0;
  while (!(fc.init_done && wk_lp_pkg::lp[PORT].dl_active)) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      fail("link did not reach DL_Active");
      return;
    end
  end
endtask

task automatic wait_idle(int limit = IDLE_TIMEOUT);
  int waited;
  waited = 0;
  while (gen_q.size() != 0 || egress_q.size() != 0 || egress_busy || expect_partner_q.size() != 0 ||
           expect_block_q.size() != 0 || !partner_idle() ||
           inject_q.size() != 0) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      fail($sformatf(
           "traffic did not settle: %0d egress, %0d to partner, %0d to block",
           egress_q.size(),
           expect_partner_q.size(),
           expect_block_q.size()
           ));
      return;
    end
  end
  repeat (400) @(posedge clk);
endtask

// tlp generation runs in its own process, so that the tests stay small
typedef struct {
  int count;
  int max_dwords;
  bit both;
  int fixed_dwords;
  int dword_steps;
  int nullify_one_in;
} request_t;

request_t gen_q[$];

function automatic void traffic(int count, int max_dwords = 32, bit both = 1'b1);
  gen_q.push_back('{count, max_dwords, both, 0, 0, 0});
endfunction

// posted writes of fixed + (i mod steps) * 4 dwords
function automatic void writes(int count, int fixed_dwords, int dword_steps = 1);
  gen_q.push_back('{count, 0, 1'b0, fixed_dwords, dword_steps, 0});
endfunction

function automatic void nullified_mix(int count, int max_dwords, int one_in);
  gen_q.push_back('{count, max_dwords, 1'b0, 0, 0, one_in});
endfunction

initial
  forever begin
    request_t r;
    @(posedge clk);
    while (gen_q.size() != 0) begin
      r = gen_q.pop_front();
      for (int i = 0; i < r.count; i++) begin
        if (r.fixed_dwords != 0) begin
          send_block(make_tlp(0, r.fixed_dwords + 4 * (i % r.dword_steps), i));
        end else begin
          send_block(random_tlp(i, r.max_dwords), r.nullify_one_in != 0 && $urandom_range(
                     r.nullify_one_in - 1) == 0);
        end
        if (r.both) send_partner(random_tlp(i, r.max_dwords));
      end
    end
  end

task automatic expect_no(wk_err_e e);
  if (err_count[e] != 0) fail($sformatf("unexpected %s, %0d times", e.name(), err_count[e]));
endtask

task automatic expect_some(wk_err_e e);
  if (err_count[e] == 0) fail($sformatf("%s was not raised", e.name()));
endtask

// the partner models report protocol errors and receiver overflows themselves
task automatic check_partner_clean();
  if (wk_tb_pkg::errors != 0) fail($sformatf("%0d errors in the link partner", wk_tb_pkg::errors));
endtask

task automatic finish();
  check_partner_clean();
  if (tlps_skipped > tlps_nullified) fail("sequence numbers skipped without a packet cut short");
  if (errors == 0) $display("TEST PASSED");
  else $fatal(1, "TEST FAILED with %0d errors", errors);
  $finish;
endtask
