module wk_lp_dll
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
(
    input int   port,
    input logic clk,
    input logic rst_n
);

  /* verilator no_inline_module */

  localparam int FC_INIT_PERIOD = 128;
  localparam int HDR_MOD = 256;
  localparam int DATA_MOD = 4096;

  typedef enum int {
    DL_INACTIVE,
    DL_FC_INIT1,
    DL_FC_INIT2,
    DL_ACTIVE
  } dl_state_e;

  typedef struct {
    logic [11:0] seq;
    bytes_t      packet;
    wk_tlp       tlp;
  } replay_t;

  dl_state_e state;

  // credits of the block, as its fc dllps grant them
  bit fc_seen[3];
  bit hdr_infinite[3];
  bit data_infinite[3];
  int limit_hdr[3];
  int limit_data[3];
  int used_hdr[3];
  int used_data[3];

  // credits the partner grants the block
  int alloc_hdr[3];
  int alloc_data[3];
  int got_hdr[3];
  int got_data[3];
  int held_hdr[3];
  int held_data[3];
  int unreported_hdr[3];
  int unreported_data[3];
  bit update_due[3];
  int update_timer;

  // transmit side
  logic [11:0] next_seq;
  logic [11:0] ackd_seq;
  replay_t unacked[$];
  int replay_pos;
  int replay_timer;
  int fc_timer;
  int fc_index;
  int update_index;

  // receive side
  logic [11:0] next_rcv;
  bytes_t first_sent[int];
  bit nak_scheduled;
  bit nak_due;
  bit ack_pending;
  bit ack_due;
  int ack_timer;

  function automatic int modulo(int value, int range);
    return ((value % range) + range) % range;
  endfunction

  function automatic bit fits(int limit, int used, int need, int range);
    return modulo(limit - (used + need), range) <= range / 2;
  endfunction

  function automatic int class_index(wk_class_e cls);
    return cls == CLS_P ? 0 : cls == CLS_NP ? 1 : 2;
  endfunction

  function automatic void reset_state();
    state = DL_INACTIVE;
    foreach (fc_seen[c]) begin
      fc_seen[c] = 1'b0;
      hdr_infinite[c] = 1'b0;
      data_infinite[c] = 1'b0;
      limit_hdr[c] = 0;
      limit_data[c] = 0;
      used_hdr[c] = 0;
      used_data[c] = 0;
      got_hdr[c] = 0;
      got_data[c] = 0;
      held_hdr[c] = 0;
      held_data[c] = 0;
      unreported_hdr[c] = 0;
      unreported_data[c] = 0;
      update_due[c] = 1'b0;
    end
    next_seq = 12'd0;
    ackd_seq = 12'd4095;
    next_rcv = 12'd0;
    first_sent.delete();
    unacked.delete();
    replay_pos = -1;
    replay_timer = 0;
    fc_timer = 0;
    fc_index = 0;
    update_index = 0;
    update_timer = 0;
    nak_scheduled = 1'b0;
    nak_due = 1'b0;
    ack_pending = 1'b0;
    ack_due = 1'b0;
    ack_timer = 0;
  endfunction

  function automatic void start_init(wk_lp_port port_state);
    reset_state();
    state = DL_FC_INIT1;
    for (int c = 0; c < 3; c++) begin
      alloc_hdr[c]  = port_state.adv_hdr[c];
      alloc_data[c] = port_state.adv_data[c];
    end
  endfunction

  // dllps toward the block, with the fault knobs applied
  function automatic void send_dllp(wk_lp_port port_state, logic [31:0] word, bit may_fault);
    packet_t packet;
    bit bad = 1'b0;
    if (may_fault && port_state.drop_dllp_pct > 0 && $urandom_range(99) < port_state.drop_dllp_pct)
      return;
    if (port_state.bad_dllp_crc > 0) begin
      bad = 1'b1;
      port_state.bad_dllp_crc--;
    end else if (port_state.bad_dllp_pct > 0 && $urandom_range(99) < port_state.bad_dllp_pct) begin
      bad = 1'b1;
    end
    packet.bytes = dllp_packet(word, bad);
    packet.dllp = 1'b1;
    packet.nullified = 1'b0;
    packet.tlp = null;
    port_state.to_block.push_back(packet);
    if (may_fault && port_state.dup_dllp_pct > 0 && $urandom_range(99) < port_state.dup_dllp_pct)
      port_state.to_block.push_back(packet);
  endfunction

  function automatic void send_tlp_packet(wk_lp_port port_state, bytes_t bytes, wk_tlp tlp = null);
    packet_t packet;
    packet.bytes = bytes;
    packet.dllp = 1'b0;
    packet.nullified = 1'b0;
    packet.tlp = tlp;
    port_state.to_block.push_back(packet);
  endfunction

  // ack or nak from the block
  function automatic void take_acknak(wk_lp_port port_state, bit nak, logic [11:0] seq);
    int span = modulo(int'(next_seq) - 1 - int'(ackd_seq), 4096);
    int offset = modulo(int'(next_seq) - 1 - int'(seq), 4096);
    int freed = 0;
    if (offset > span) begin
      error($sformatf(
            "port %0d: block sent %s %0d outside the unacknowledged range (next %0d, acked %0d)",
            port,
            nak ? "Nak" : "Ack",
            seq,
            next_seq,
            ackd_seq
            ));
      return;
    end
    while (unacked.size() != 0 && modulo(
        int'(seq) - int'(unacked[0].seq), 4096
    ) < 2048) begin
      void'(unacked.pop_front());
      freed++;
    end
    ackd_seq = seq;
    if (freed > 0) replay_timer = 0;
    if (replay_pos >= 0) replay_pos = replay_pos > freed ? replay_pos - freed : 0;
    if (nak) begin
      port_state.naks_received++;
      if (unacked.size() != 0) begin
        replay_pos   = 0;
        replay_timer = 0;
      end
    end else port_state.acks_received++;
  endfunction

  // fc dllp from the block
  function automatic void take_fc(wk_lp_port port_state, logic [7:0] kind, logic [7:0] hdr,
                                  logic [11:0] data);
    int c = int'(kind[5:4]);
    if (kind[2:0] != 3'd0) begin
      error($sformatf("port %0d: block sent an fc dllp for vc %0d", port, kind[2:0]));
      return;
    end
    if (c > 2) begin
      error($sformatf("port %0d: block sent fc dllp type %h", port, kind));
      return;
    end
    if (kind[7:6] != 2'b10) begin
      if (!fc_seen[c]) begin
        int expect_hdr = c == 0 ? ADV_PH : c == 1 ? ADV_NPH : ADV_CPLH;
        int expect_data = c == 0 ? ADV_PD : c == 1 ? ADV_NPD : ADV_CPLD;
        fc_seen[c] = 1'b1;
        hdr_infinite[c] = hdr == 0;
        data_infinite[c] = data == 0;
        limit_hdr[c] = int'(hdr);
        limit_data[c] = int'(data);
        if (int'(hdr) != expect_hdr || int'(data) != expect_data)
          error($sformatf(
                "port %0d: block advertised class %0d as %0d/%0d, expected %0d/%0d",
                port,
                c,
                hdr,
                data,
                expect_hdr,
                expect_data
                ));
      end
      if (state == DL_FC_INIT1 && fc_seen[0] && fc_seen[1] && fc_seen[2]) begin
        state = DL_FC_INIT2;
        fc_index = 0;
        fc_timer = 0;
      end
      if (kind[7:6] == 2'b11 && state == DL_FC_INIT2) state = DL_ACTIVE;
    end else begin
      port_state.updates_received++;
      if (state == DL_FC_INIT2) state = DL_ACTIVE;
      if (!hdr_infinite[c]) limit_hdr[c] = int'(hdr);
      if (!data_infinite[c]) limit_data[c] = int'(data);
    end
  endfunction

  function automatic void take_dllp(wk_lp_port port_state, bytes_t bytes);
    logic [15:0] crc;
    logic [ 7:0] kind;
    if (bytes.size() != 6) begin
      error($sformatf("port %0d: block sent a dllp of %0d bytes", port, bytes.size()));
      return;
    end
    crc = crc16(bytes, 4);
    if ({bytes[5], bytes[4]} != crc) begin
      error($sformatf("port %0d: block sent a dllp with a bad crc", port));
      return;
    end
    kind = bytes[0];
    if (kind == DLLP_ACK || kind == DLLP_NAK)
      take_acknak(port_state, kind == DLLP_NAK, {bytes[2][3:0], bytes[3]});
    else if (kind[7:6] != 2'b00)
      take_fc(port_state, kind, {bytes[1][5:0], bytes[2][7:6]}, {bytes[2][3:0], bytes[3]});
    else error($sformatf("port %0d: block sent dllp type %h", port, kind));
  endfunction

  // tlp from the block
  function automatic void take_tlp(wk_lp_port port_state, bytes_t bytes);
    logic [31:0] lcrc;
    logic [31:0] sent;
    logic [11:0] seq;
    int distance;
    if (bytes.size() < 18) begin
      error($sformatf("port %0d: block sent a tlp packet of %0d bytes", port, bytes.size()));
      return;
    end
    lcrc = crc32(bytes, 0, bytes.size() - 4);
    sent = get_le32(bytes, bytes.size() - 4);
    if (sent == ~lcrc) begin
      port_state.nullified_received++;
      return;
    end
    seq = {bytes[0][3:0], bytes[1]};

    // a tlp sent again before it was accepted must repeat its first transmission bit for bit
    if (sent == lcrc) begin
      if (!first_sent.exists(seq)) first_sent[seq] = bytes;
      else if (first_sent[seq] != bytes)
        error($sformatf("port %0d: sequence number %0d sent again with other bytes", port, seq));
    end

    if (sent != lcrc || port_state.corrupt_rx > 0) begin
      if (sent != lcrc) error($sformatf("port %0d: block sent a tlp with a bad lcrc", port));
      else port_state.corrupt_rx--;
      if (!nak_scheduled) begin
        nak_scheduled = 1'b1;
        nak_due = 1'b1;
      end
      return;
    end
    distance = modulo(int'(next_rcv) - int'(seq), 4096);
    if (seq == next_rcv) begin
      wk_tlp tlp = new();
      int c;
      int need;
      first_sent.delete(seq);
      for (int i = 2; i < bytes.size() - 4; i++) tlp.b.push_back(bytes[i]);
      tlp.port = port;
      tlp.seen = cycle;
      c = class_index(tlp.cls());
      need = tlp.data_credits();
      if (state == DL_FC_INIT2) state = DL_ACTIVE;
      if ((port_state.adv_hdr[c] != 0 && !fits(
              alloc_hdr[c], got_hdr[c], 1, HDR_MOD
          )) || (port_state.adv_data[c] != 0 && !fits(
              alloc_data[c], got_data[c], need, DATA_MOD
          )))
        error(
            $sformatf(
            "port %0d: block sent %s beyond the partner's class %0d credits", port, tlp.sprint(), c
            ));
      got_hdr[c]  = modulo(got_hdr[c] + 1, HDR_MOD);
      got_data[c] = modulo(got_data[c] + need, DATA_MOD);
      held_hdr[c] += 1;
      held_data[c] += need;
      next_rcv = 12'(int'(next_rcv) + 1);
      nak_scheduled = 1'b0;
      nak_due = 1'b0;
      if (!ack_pending) begin
        ack_pending = 1'b1;
        ack_timer   = port_state.ack_delay;
      end
      port_state.tlps_received++;
      port_state.rx_q.push_back(tlp);
      log_link(EV_EGRESS, port, tlp);
    end else if (distance >= 1 && distance <= 2048) begin
      port_state.duplicates_received++;
      ack_due = 1'b1;
    end else if (!nak_scheduled) begin
      nak_scheduled = 1'b1;
      nak_due = 1'b1;
    end
  endfunction

  // next tlp to send, replays first
  function automatic bit send_tlp(wk_lp_port port_state);
    wk_tlp tlp;
    replay_t entry;
    int c;
    int need;
    if (replay_pos >= 0) begin
      if (replay_pos < unacked.size()) begin
        send_tlp_packet(port_state, unacked[replay_pos].packet, unacked[replay_pos].tlp);
        replay_pos++;
        port_state.tlps_replayed++;
        if (replay_pos >= unacked.size()) replay_pos = -1;
        return 1'b1;
      end
      replay_pos = -1;
    end
    if (port_state.tx_q.size() == 0 || unacked.size() >= 2048) return 1'b0;
    tlp = port_state.tx_q[0];
    c = class_index(tlp.cls());
    need = tlp.data_credits();
    if (!hdr_infinite[c] && !fits(limit_hdr[c], used_hdr[c], 1, HDR_MOD)) return 1'b0;
    if (!data_infinite[c] && !fits(limit_data[c], used_data[c], need, DATA_MOD)) return 1'b0;
    if (port_state.nullify_tx > 0 || (port_state.nullify_tx_pct > 0 && $urandom_range(
            99
        ) < port_state.nullify_tx_pct)) begin
      bytes_t copy = tlp_packet(next_seq, tlp.b, 1'b0, 1'b1);
      if (port_state.nullify_tx > 0) port_state.nullify_tx--;
      send_tlp_packet(port_state, copy);
      return 1'b1;
    end
    void'(port_state.tx_q.pop_front());
    used_hdr[c] = modulo(used_hdr[c] + 1, HDR_MOD);
    used_data[c] = modulo(used_data[c] + need, DATA_MOD);
    entry.seq = next_seq;
    entry.packet = tlp_packet(next_seq, tlp.b, 1'b0, 1'b0);
    entry.tlp = tlp;
    if (unacked.size() == 0) replay_timer = 0;
    unacked.push_back(entry);
    next_seq = 12'(int'(next_seq) + 1);
    tlp.port = port;
    tlp.seen = cycle;
    log_link(EV_INGRESS, port, tlp);
    port_state.tlps_sent++;
    if (tlp.kind() == KIND_CPL && tlp.final_completion()) port_state.final_cpls_sent++;
    if (port_state.corrupt_tx > 0 || (port_state.corrupt_tx_pct > 0 && $urandom_range(
            99
        ) < port_state.corrupt_tx_pct)) begin
      bytes_t bad = tlp_packet(entry.seq, tlp.b, 1'b1, 1'b0);
      if (port_state.corrupt_tx > 0) port_state.corrupt_tx--;
      send_tlp_packet(port_state, bad);
    end else if (port_state.cut_tx > 0 && entry.packet.size() > 2 * BEAT_BYTES) begin
      packet_t packet;
      int beats = (entry.packet.size() - 1) / BEAT_BYTES / 2;
      for (int i = 0; i < BEAT_BYTES * beats; i++) packet.bytes.push_back(entry.packet[i]);
      packet.cut = 1'b1;
      port_state.cut_tx--;
      port_state.to_block.push_back(packet);
    end else send_tlp_packet(port_state, entry.packet, tlp);
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    wk_lp_port port_state;
    port_state = lp[port];
    if (!rst_n || !port_state.phy_up) begin
      if (state != DL_INACTIVE) begin
        foreach (unacked[i]) log_link(EV_INGRESS_LOST, port, unacked[i].tlp);
        log_link(EV_LINK_DOWN, port, null);
      end
      reset_state();
      port_state.dl_active = 1'b0;
    end else begin
      if (state == DL_INACTIVE) start_init(port_state);

      // receive
      while (port_state.from_block.size() != 0) begin
        packet_t packet;
        packet = port_state.from_block.pop_front();
        if (packet.nullified) port_state.nullified_received++;
        else if (packet.dllp) take_dllp(port_state, packet.bytes);
        else take_tlp(port_state, packet.bytes);
      end

      // credit returns, held per class while a test stops them, and reported in batches
      for (int c = 0; c < 3; c++) begin
        if (!port_state.hold_updates[c] && (held_hdr[c] != 0 || held_data[c] != 0)) begin
          alloc_hdr[c]  = modulo(alloc_hdr[c] + held_hdr[c], HDR_MOD);
          alloc_data[c] = modulo(alloc_data[c] + held_data[c], DATA_MOD);
          unreported_hdr[c] += held_hdr[c];
          unreported_data[c] += held_data[c];
          held_hdr[c]  = 0;
          held_data[c] = 0;
        end
        if (port_state.adv_hdr[c] != 0 && unreported_hdr[c] != 0 &&
            (4 * unreported_hdr[c] >= port_state.adv_hdr[c] ||
             (port_state.adv_data[c] != 0 && 4 * unreported_data[c] >= port_state.adv_data[c])))
          update_due[c] = 1'b1;
      end

      // timers
      if (ack_pending) begin
        if (ack_timer <= 0) begin
          ack_due = 1'b1;
          ack_pending = 1'b0;
        end else ack_timer--;
      end
      if (unacked.size() != 0) begin
        replay_timer++;
        if (replay_timer >= port_state.replay_timeout && replay_pos < 0) begin
          replay_pos   = 0;
          replay_timer = 0;
        end
      end
      fc_timer++;
      update_timer++;
      if (update_timer >= port_state.update_period) begin
        update_timer = 0;
        for (int c = 0; c < 3; c++)
        if (!port_state.hold_updates[c] && port_state.adv_hdr[c] != 0) update_due[c] = 1'b1;
      end
      for (int c = 0; c < 3; c++) begin
        port_state.block_limit_hdr[c] = limit_hdr[c];
        port_state.block_limit_data[c] = limit_data[c];
        port_state.block_used_hdr[c] = used_hdr[c];
        port_state.block_used_data[c] = used_data[c];
      end

      if (state == DL_ACTIVE && !port_state.dl_active) log_link(EV_LINK_UP, port, null);
      port_state.dl_active = state == DL_ACTIVE;

      // transmit one packet at a time, highest priority first
      if (port_state.to_block.size() < 2) begin
        if (port_state.nak_storm > 0) begin
          send_dllp(port_state, dllp_acknak(1'b1, 12'(int'(next_rcv) - 1)), 1'b0);
          port_state.nak_storm--;
          port_state.naks_sent++;
        end else if (nak_due) begin
          send_dllp(port_state, dllp_acknak(1'b1, 12'(int'(next_rcv) - 1)), 1'b1);
          nak_due = 1'b0;
          port_state.naks_sent++;
        end else if (ack_due && !port_state.hold_acks) begin
          send_dllp(port_state, dllp_acknak(1'b0, 12'(int'(next_rcv) - 1)), 1'b1);
          ack_due = 1'b0;
        end else if ((state == DL_FC_INIT1 || state == DL_FC_INIT2) && fc_index < 3 &&
                     !port_state.hold_init) begin
          automatic logic [7:0] base = state == DL_FC_INIT1 ? DLLP_INIT_FC1 : DLLP_INIT_FC2;
          send_dllp(
              port_state, dllp_fc(
              base, fc_index, 8'(port_state.adv_hdr[fc_index]), 12'(port_state.adv_data[fc_index])),
              1'b0);
          fc_index++;
        end else if (state == DL_ACTIVE && (update_due[0] || update_due[1] || update_due[2])) begin
          automatic int c = update_index;
          while (!update_due[c]) c = (c + 1) % 3;
          update_due[c] = 1'b0;
          unreported_hdr[c] = 0;
          unreported_data[c] = 0;
          update_index = (c + 1) % 3;
          send_dllp(port_state, dllp_fc(DLLP_UPDATE_FC, c, 8'(alloc_hdr[c]), 12'(alloc_data[c])),
                    1'b1);
        end else if (state == DL_ACTIVE) begin
          void'(send_tlp(port_state));
        end
      end
      if (fc_timer >= FC_INIT_PERIOD) begin
        fc_timer = 0;
        fc_index = 0;
      end
    end
  end

endmodule
