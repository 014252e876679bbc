// root port side of the link, written from the Base Specification and kept apart from the models

typedef struct {
  int     seq;
  bytes_t packet;
} sent_t;

// flow control initialization
int fc_state;
int fc_timer;
bit partner_fc_seen[3];
int partner_init_hdr[3];
int partner_init_data[3];

// credits the partner grants, and what has been sent against them
int partner_limit_hdr[3];
int partner_limit_data[3];
bit partner_hdr_inf[3];
bit partner_data_inf[3];
int used_hdr[3];
int used_data[3];
bit ignore_credits;

// credits this side grants, and what the partner has used
int alloc_hdr[3];
int alloc_data[3];
bit hold_updates;
int update_timer;
int updates_seen[3];

// transmit
bytes_t dllp_q[$];
wk_tlp tlp_q[$];
sent_t unacked[$];
int next_seq;
int acked_seq;
int replay_pos;
int replay_timer;
bytes_t tx_packet;
bit tx_packet_dllp;
bit tx_packet_nullify;
bit tx_open;
int tx_offset;
int nullify_next;
int duplicate_next;
bytes_t resend_q[$];
int tlps_sent;
int tlps_replayed;
longint unsigned tx_link_bytes;

// receive
bytes_t rx_bytes;
int next_rcv;
bit ack_pending;
int ack_timer;
bit hold_acks;
bit nak_sent;
bytes_t first_copy[int];
wk_tlp taken[$];
int tlps_taken;
int duplicates_seen;
int bad_lcrc_seen;
int nullified_seen;
int bad_dllps_seen;
int naks_seen;
longint unsigned rx_link_bytes;

function automatic void reset_block();
  fc_state = 1;
  fc_timer = 0;
  for (int c = 0; c < 3; c++) begin
    partner_fc_seen[c] = 1'b0;
    partner_limit_hdr[c] = 0;
    partner_limit_data[c] = 0;
    partner_hdr_inf[c] = 1'b0;
    partner_data_inf[c] = 1'b0;
    used_hdr[c] = 0;
    used_data[c] = 0;
  end
  alloc_hdr = '{ADV_PH, ADV_NPH, ADV_CPLH};
  alloc_data = '{ADV_PD, ADV_NPD, ADV_CPLD};
  update_timer = 0;
  dllp_q.delete();
  resend_q.delete();
  unacked.delete();
  next_seq = 0;
  acked_seq = SEQ_SPACE - 1;
  replay_pos = -1;
  replay_timer = 0;
  tx_open = 1'b0;
  rx_bytes.delete();
  next_rcv = 0;
  ack_pending = 1'b0;
  nak_sent = 1'b0;
  first_copy.delete();
endfunction

function automatic bytes_t dllp_bytes(logic [7:0] b0, logic [7:0] b1, logic [7:0] b2,
                                      logic [7:0] b3);
  bytes_t packet = '{b0, b1, b2, b3};
  logic [15:0] crc = ref_dllp_crc(packet);
  packet.push_back(crc[7:0]);
  packet.push_back(crc[15:8]);
  return packet;
endfunction

function automatic void queue_acknak(bit nak, int seq);
  int wrapped = (seq + SEQ_SPACE) % SEQ_SPACE;
  dllp_q.push_back(dllp_bytes(nak ? 8'h10 : 8'h00, 8'h00, 8'(wrapped >> 8), 8'(wrapped)));
endfunction

// the class sits in bits 5:4 of the type byte, the header count spans bytes 1 and 2
function automatic void queue_fc(logic [7:0] base, int cls, int hdr, int data);
  dllp_q.push_back(
      dllp_bytes(
      base | 8'(cls << 4), {2'b00, 6'(hdr >> 2)}, {2'(hdr), 2'b00, 4'(data >> 8)}, 8'(data)));
endfunction

function automatic bytes_t link_packet(int seq, const ref bytes_t tlp, input bit bad,
                                       input bit nullified);
  bytes_t packet;
  logic [31:0] lcrc;
  packet.push_back(8'(seq >> 8) & 8'h0F);
  packet.push_back(8'(seq));
  foreach (tlp[i]) packet.push_back(tlp[i]);
  lcrc = ref_lcrc(packet, packet.size());
  if (nullified) lcrc = ~lcrc;
  if (bad) lcrc ^= 32'h0001_0000;
  for (int i = 0; i < 4; i++) packet.push_back(lcrc[8*i+:8]);
  return packet;
endfunction

function automatic bit fits(int limit, int used, int need, int range);
  return ((limit - used - need) % range + range) % range <= range / 2;
endfunction

// dllp from the partner
function automatic void take_dllp(const ref bytes_t packet);
  logic [7:0] kind;
  int seq;
  int hdr;
  int data;
  int c;
  if (packet.size() != 6 || ref_dllp_crc(packet) != {packet[5], packet[4]}) begin
    bad_dllps_seen++;
    return;
  end
  kind = packet[0];
  seq  = int'({packet[2][3:0], packet[3]});
  hdr  = int'({packet[1][5:0], packet[2][7:6]});
  data = int'({packet[2][3:0], packet[3]});
  c    = int'(kind[5:4]);
  if (kind == 8'h00 || kind == 8'h10) begin
    int span = seq_distance(acked_seq, next_seq - 1);
    if (seq_distance(acked_seq, seq) > span) begin
      error(
          $sformatf(
          "partner sent %s %0d outside the unacknowledged range", kind == 8'h10 ? "Nak" : "Ack", seq
          ));
      return;
    end
    while (unacked.size() != 0 && seq_distance(
        unacked[0].seq, seq
    ) < SEQ_SPACE / 2) begin
      void'(unacked.pop_front());
      if (replay_pos > 0) replay_pos--;
      replay_timer = 0;
    end
    acked_seq = seq;
    if (kind == 8'h10) begin
      naks_seen++;
      if (unacked.size() != 0) replay_pos = 0;
    end
  end else if (kind[2:0] == 3'd0 && c < 3 && (kind[7:6] == 2'b01 || kind[7:6] == 2'b11)) begin
    // values are taken from the first InitFC1 or InitFC2 of each class
    if (!partner_fc_seen[c]) begin
      partner_fc_seen[c] = 1'b1;
      partner_init_hdr[c] = hdr;
      partner_init_data[c] = data;
      partner_hdr_inf[c] = hdr == 0;
      partner_data_inf[c] = data == 0;
      partner_limit_hdr[c] = hdr;
      partner_limit_data[c] = data;
    end
    if (fc_state == 1 && partner_fc_seen[0] && partner_fc_seen[1] && partner_fc_seen[2]) begin
      fc_state = 2;
      fc_timer = 0;
    end
    if (fc_state == 2 && kind[7:6] == 2'b11) fc_state = 3;
  end else if (kind[7:4] >= 4'h8 && kind[7:4] <= 4'hA && kind[2:0] == 3'd0) begin
    updates_seen[c]++;
    if (fc_state == 2) fc_state = 3;
    if (!partner_hdr_inf[c]) partner_limit_hdr[c] = hdr;
    if (!partner_data_inf[c]) partner_limit_data[c] = data;
  end else begin
    error($sformatf("partner sent dllp type %h", kind));
  end
endfunction

// tlp from the partner
function automatic void take_tlp(const ref bytes_t packet);
  logic [31:0] sent;
  logic [31:0] good;
  int seq;
  if (packet.size() < 18) begin
    error($sformatf("partner sent a tlp packet of %0d bytes", packet.size()));
    return;
  end
  good = ref_lcrc(packet, packet.size() - 4);
  sent = {
    packet[packet.size()-1],
    packet[packet.size()-2],
    packet[packet.size()-3],
    packet[packet.size()-4]
  };
  seq = int'({packet[0][3:0], packet[1]});
  if (sent == ~good) begin
    nullified_seen++;
    return;
  end
  if (sent != good) begin
    bad_lcrc_seen++;
    if (!nak_sent) begin
      queue_acknak(1'b1, next_rcv - 1);
      nak_sent = 1'b1;
    end
    return;
  end

  // a packet sent again repeats its first transmission
  if (first_copy.exists(seq) && first_copy[seq] != packet)
    error($sformatf("partner sent sequence number %0d again with other bytes", seq));

  if (seq == next_rcv % SEQ_SPACE) begin
    wk_tlp tlp = new();
    int c;
    for (int i = 2; i < packet.size() - 4; i++) tlp.b.push_back(packet[i]);
    tlp.seen = wk_tb_pkg::cycle;
    c = class_of(tlp.b);
    alloc_hdr[c] = (alloc_hdr[c] + 1) % 256;
    alloc_data[c] = (alloc_data[c] + data_credits_of(tlp.b)) % 4096;
    first_copy[seq] = packet;
    first_copy.delete((seq + SEQ_SPACE / 2) % SEQ_SPACE);
    next_rcv = (next_rcv + 1) % SEQ_SPACE;
    nak_sent = 1'b0;
    if (!ack_pending) begin
      ack_pending = 1'b1;
      ack_timer   = ACK_CYCLES;
    end
    tlps_taken++;
    taken.push_back(tlp);
  end else if (seq_distance(
          seq, next_rcv
      ) >= 1 && seq_distance(
          seq, next_rcv
      ) <= SEQ_SPACE / 2) begin
    duplicates_seen++;
    if (!hold_acks) queue_acknak(1'b0, next_rcv - 1);
  end else if (!nak_sent) begin
    queue_acknak(1'b1, next_rcv - 1);
    nak_sent = 1'b1;
  end
endfunction

// next packet toward the partner: dllps, then replays, then new tlps within the partner's credits
function automatic bit next_packet();
  tx_packet_dllp = 1'b0;
  tx_packet_nullify = 1'b0;
  if (dllp_q.size() != 0) begin
    tx_packet = dllp_q.pop_front();
    tx_packet_dllp = 1'b1;
    return 1'b1;
  end
  if (fc_state != 3) return 1'b0;
  if (resend_q.size() != 0) begin
    tx_packet = resend_q.pop_front();
    return 1'b1;
  end
  if (replay_pos >= 0 && replay_pos < unacked.size()) begin
    tx_packet = unacked[replay_pos].packet;
    replay_pos++;
    if (replay_pos >= unacked.size()) replay_pos = -1;
    tlps_replayed++;
    return 1'b1;
  end
  replay_pos = -1;
  if (tlp_q.size() != 0 && unacked.size() < SEQ_SPACE / 2) begin
    wk_tlp tlp = tlp_q[0];
    int c = class_of(tlp.b);
    int need = data_credits_of(tlp.b);
    sent_t entry;
    if (!ignore_credits && ((!partner_hdr_inf[c] && !fits(
            partner_limit_hdr[c], used_hdr[c], 1, 256
        )) || (!partner_data_inf[c] && !fits(
            partner_limit_data[c], used_data[c], need, 4096
        ))))
      return 1'b0;
    if (nullify_next > 0) begin
      nullify_next--;
      tx_packet = link_packet(next_seq, tlp.b, 1'b0, 1'b1);
      tx_packet_nullify = 1'b1;
      return 1'b1;
    end
    void'(tlp_q.pop_front());
    used_hdr[c] = (used_hdr[c] + 1) % 256;
    used_data[c] = (used_data[c] + need) % 4096;
    entry.seq = next_seq;
    entry.packet = link_packet(next_seq, tlp.b, 1'b0, 1'b0);
    if (unacked.size() == 0) replay_timer = 0;
    unacked.push_back(entry);
    next_seq = (next_seq + 1) % SEQ_SPACE;
    tlps_sent++;
    tx_packet = entry.packet;
    if (duplicate_next > 0) begin
      duplicate_next--;
      resend_q.push_back(entry.packet);
    end
    return 1'b1;
  end
  return 1'b0;
endfunction

always @(posedge clk) begin
  if (!rst_n || !link_up) begin
    reset_block();
    tx_valid <= 1'b0;
    tx_sop <= 1'b0;
    tx_eop <= 1'b0;
    tx_data <= '0;
    tx_type <= PKT_TLP;
    tx_nbytes <= '0;
    tx_nullify <= 1'b0;
  end else begin
    // receive
    if (rx_valid) begin
      if (rx_sop) rx_bytes.delete();
      if (!rx_eop && rx_nbytes != NBYTES_W'(BEAT_BYTES))
        error($sformatf("partner beat of %0d bytes inside a packet", rx_nbytes));
      for (int k = 0; k < int'(rx_nbytes); k++) rx_bytes.push_back(rx_data[8*k+:8]);
      rx_link_bytes += longint'(rx_nbytes) + (rx_sop ? 2 : 0);
      if (rx_eop) begin
        if (rx_type == PKT_DLLP) take_dllp(rx_bytes);
        else take_tlp(rx_bytes);
      end
    end

    // acknowledgement, coalesced over ACK_CYCLES
    if (ack_pending && !hold_acks) begin
      if (ack_timer == 0) begin
        queue_acknak(1'b0, next_rcv - 1);
        ack_pending = 1'b0;
      end else ack_timer--;
    end

    // flow control initialization and updates
    if (fc_state != 3) begin
      if (fc_timer == 0) begin
        for (int c = 0; c < 3; c++) begin
          queue_fc(fc_state == 1 ? 8'h40 : 8'hC0, c, c == 0 ? ADV_PH : c == 1 ? ADV_NPH : ADV_CPLH,
                   c == 0 ? ADV_PD : c == 1 ? ADV_NPD : ADV_CPLD);
        end
      end
      fc_timer = (fc_timer + 1) % FC_INIT_CYCLES;
    end else if (!hold_updates) begin
      update_timer++;
      if (update_timer >= UPDATE_CYCLES) begin
        update_timer = 0;
        for (int c = 0; c < 3; c++) queue_fc(8'h80, c, alloc_hdr[c], alloc_data[c]);
      end
    end

    // replay timer
    if (unacked.size() != 0 && replay_pos < 0) begin
      replay_timer++;
      if (replay_timer >= REPLAY_CYCLES) begin
        replay_pos   = 0;
        replay_timer = 0;
      end
    end

    // transmit
    if (tx_valid && tx_ready) begin
      tx_link_bytes += longint'(tx_nbytes) + (tx_sop ? 2 : 0);
      tx_offset += BEAT_BYTES;
      if (tx_eop) tx_open = 1'b0;
    end
    if (!tx_open && next_packet()) begin
      tx_open   = 1'b1;
      tx_offset = 0;
    end
    if (tx_open) begin
      automatic int left = tx_packet.size() - tx_offset;
      automatic logic [BEAT_W-1:0] beat = '0;
      for (int k = 0; k < BEAT_BYTES && k < left; k++) beat[8*k+:8] = tx_packet[tx_offset+k];
      tx_valid <= 1'b1;
      tx_data <= beat;
      tx_sop <= tx_offset == 0;
      tx_eop <= left <= BEAT_BYTES;
      tx_type <= tx_packet_dllp ? PKT_DLLP : PKT_TLP;
      tx_nbytes <= NBYTES_W'(left <= BEAT_BYTES ? left : BEAT_BYTES);
      tx_nullify <= tx_packet_nullify && left <= BEAT_BYTES;
    end else begin
      tx_valid <= 1'b0;
      tx_sop <= 1'b0;
      tx_eop <= 1'b0;
      tx_nullify <= 1'b0;
    end
  end
end
