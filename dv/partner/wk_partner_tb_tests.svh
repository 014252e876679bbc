// what the bench wrote into the endpoint's bar, and the memory behind the root port
byte unsigned ep_image[longint unsigned];
byte unsigned block_mem[longint unsigned];
wk_tlp cpl_q[256][$];
int block_tag;
int reads_answered;

task automatic wait_clocks(int count);
  repeat (count) @(posedge clk);
endtask

function automatic byte unsigned block_byte(longint unsigned addr);
  if (!block_mem.exists(addr)) block_mem[addr] = 8'($urandom);
  return block_mem[addr];
endfunction

// requests from the endpoint and completions for this side, sorted as they arrive
always @(posedge clk) begin
  while (taken.size() != 0) begin
    automatic wk_tlp tlp = taken.pop_front();
    case (tlp.kind())
      KIND_CPL: cpl_q[tlp.cpl_tag()].push_back(tlp);
      KIND_MWR: begin
        for (int i = 0; i < tlp.request_bytes(); i++) begin
          block_mem[tlp.address()+longint'(tlp.first_byte_offset())+longint'(i)] =
              tlp.data(tlp.first_byte_offset() + i);
        end
      end
      KIND_MRD: answer_read(tlp);
      default:  ;
    endcase
  end
end

// completions cut at 64-byte boundaries, as a completer with that RCB may
function automatic void answer_read(wk_tlp req);
  longint unsigned addr = req.address() + longint'(req.first_byte_offset());
  longint unsigned last = addr + longint'(req.request_bytes());
  reads_answered++;
  while (addr < last) begin
    longint unsigned piece_end = (addr | 64'd63) + 1;
    bytes_t payload;
    if (piece_end > last) piece_end = last;
    for (longint unsigned a = addr & ~longint'(3); a < ((piece_end + 3) & ~longint'(3)); a++)
    payload.push_back(block_byte(a));
    tlp_q.push_back(
        completion(
        BLOCK_ID, CPL_SC, int'(last - addr), req.req_id(), req.tag(), addr[6:0], payload, 1'b0, 1'b0
        ));
    addr = piece_end;
  end
endfunction

task automatic start_link(wk_rate_e rate, wk_width_e width);
  int waited;
  lp[PORT].rate = rate;
  lp[PORT].width = width;
  rst_n = 1'b0;
  wait_clocks(4);
  rst_n  = 1'b1;
  waited = 0;
  while (!link_up) begin
    wait_clocks(1);
    if (++waited > lp[PORT].train_cycles + 8)
      $fatal(1, "TEST FAILED: %0s, link never trained", test_name);
  end
  if (link_rate != rate || link_width != width)
    error($sformatf("link trained at rate %0d width %0d", link_rate, link_width));
  wait_active();
endtask

task automatic wait_active();
  int waited = 0;
  while (fc_state != 3 || !lp[PORT].dl_active) begin
    wait_clocks(1);
    if (++waited > 2000) $fatal(1, "TEST FAILED: %0s, flow control never initialized", test_name);
  end
  for (int c = 0; c < 3; c++) begin
    if (partner_init_hdr[c] != lp[PORT].adv_hdr[c] || partner_init_data[c] != lp[PORT].adv_data[c])
      error($sformatf(
            "partner advertised class %0d as %0d/%0d, set to %0d/%0d",
            c,
            partner_init_hdr[c],
            partner_init_data[c],
            lp[PORT].adv_hdr[c],
            lp[PORT].adv_data[c]
            ));
  end
endtask

task automatic configure_endpoint();
  int tag = block_tag++ % 256;
  tlp_q.push_back(cfg_request(1'b0, 1'b1, 8'd3, 5'd0, 3'd0, 16, 4'hF, BAR0[31:0], BLOCK_ID, 8'(tag)
                  ));
  wait_completion(tag, 1);
endtask

task automatic wait_completion(int tag, int count);
  int waited = 0;
  while (cpl_q[tag].size() < count) begin
    wait_clocks(1);
    if (++waited > 50000) $fatal(1, "TEST FAILED: %0s, no completion for tag %0d", test_name, tag);
  end
endtask

// writes cut at 4 KB, as a requester must
function automatic void block_write(longint unsigned offset, int count);
  while (count > 0) begin
    longint unsigned addr = BAR0 + offset;
    int piece = 4096 - int'(addr[11:0]);
    bytes_t payload;
    if (piece > count) piece = count;
    for (int i = 0; i < piece; i++) begin
      payload.push_back(8'($urandom));
      ep_image[addr+longint'(i)] = payload[i];
    end
    tlp_q.push_back(mem_write(addr, payload, BLOCK_ID, 8'h00, 1'b0, 1'b0));
    offset += longint'(piece);
    count -= piece;
  end
endfunction

// a read of the endpoint's bar, checked against what was written and the completion rules
task automatic block_read(longint unsigned offset, int count);
  int tag = block_tag++ % 256;
  int received = 0;
  longint unsigned addr = BAR0 + offset;
  if (count > 4096 - int'(addr[11:0])) count = 4096 - int'(addr[11:0]);
  cpl_q[tag].delete();
  tlp_q.push_back(mem_read(addr, count, BLOCK_ID, 8'(tag), 1'b0, 1'b0));
  while (received < count) begin
    wk_tlp cpl;
    int lead;
    wait_completion(tag, 1);
    cpl = cpl_q[tag].pop_front();
    if (cpl.status() != CPL_SC || cpl.req_id() != {8'd3, 8'd0} || cpl.cpl_req_id() != BLOCK_ID) begin
      error($sformatf("read at %h: %s", addr, cpl.sprint()));
      return;
    end
    if (cpl.byte_count() != count - received || cpl.lower_addr() != 7'(addr + longint'(received)))
      error($sformatf("read at %h of %0d: %s after %0d bytes", addr, count, cpl.sprint(), received
            ));
    lead = int'(cpl.lower_addr()) & 3;
    for (int i = 0; lead + i < cpl.payload_bytes() && received < count; i++) begin
      longint unsigned at = addr + longint'(received);
      if (!ep_image.exists(at)) error($sformatf("read at %h covers unwritten byte %h", addr, at));
      else if (cpl.data(lead + i) != ep_image[at])
        error($sformatf(
              "read at %h byte %h is %02x, written %02x", addr, at, cpl.data(lead + i), ep_image[at]
              ));
      received++;
    end
  end
endtask

// the endpoint writes and reads the root port's memory
task automatic endpoint_traffic(int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned addr = 64'h0000_0001_0000_0000 + longint'($urandom_range(0, 65535));
    int count = $urandom_range(1, 512);
    bytes_t payload;
    wk_ep_req req;
    int waited;
    if (addr[11:0] + 12'(count - 1) < addr[11:0]) count = 4096 - int'(addr[11:0]);
    for (int i = 0; i < count; i++) payload.push_back(8'($urandom));
    ep[PORT].mem_write(addr, payload);
    req = ep[PORT].mem_read(addr, count);
    waited = 0;
    while (!req.done) begin
      wait_clocks(1);
      if (++waited > 50000) $fatal(1, "TEST FAILED: %0s, endpoint read never completed", test_name);
    end
    if (req.failed || req.data.size() != count) begin
      error($sformatf(
            "endpoint read at %h of %0d: status %0d, %0d bytes",
            addr,
            count,
            req.status,
            req.data.size()
            ));
    end else begin
      foreach (payload[i])
      if (req.data[i] != payload[i])
        error($sformatf(
              "endpoint read at %h byte %0d is %02x, wrote %02x", addr, i, req.data[i], payload[i]
              ));
    end
  end
endtask

task automatic bar_traffic(int rounds);
  for (int round = 0; round < rounds; round++) begin
    int count = $urandom_range(1, 512);
    longint unsigned offset = longint'($urandom_range(0, BAR0_BYTES - count - 1));
    block_write(offset, count);
    block_read(offset, count);
  end
endtask

task automatic drain();
  int waited = 0;
  while (tlp_q.size() != 0 || unacked.size() != 0 || lp[PORT].tx_q.size() != 0 ||
         lp[PORT].to_block.size() != 0) begin
    wait_clocks(1);
    if (++waited > 100000) $fatal(1, "TEST FAILED: %0s, traffic did not drain", test_name);
  end
  wait_clocks(200);
endtask

// every credit the partner took is returned once the link is idle
task automatic check_credits_returned();
  for (int c = 0; c < 3; c++) begin
    if (!partner_hdr_inf[c] && (partner_limit_hdr[c] - used_hdr[c] + 256) % 256 != lp[PORT].adv_hdr[c])
      error($sformatf(
            "class %0d: %0d header credits returned of %0d",
            c,
            (partner_limit_hdr[c] - used_hdr[c] + 256) % 256,
            lp[PORT].adv_hdr[c]
            ));
    if (!partner_data_inf[c] &&
        (partner_limit_data[c] - used_data[c] + 4096) % 4096 != lp[PORT].adv_data[c])
      error($sformatf(
            "class %0d: %0d data credits returned of %0d",
            c,
            (partner_limit_data[c] - used_data[c] + 4096) % 4096,
            lp[PORT].adv_data[c]
            ));
  end
endtask

// known answers of the Base Specification's crcs, and the packet builders the models use
task automatic test_crc();
  bytes_t b;
  bytes_t packet;
  b = {};
  repeat (14) b.push_back(8'h00);
  if (ref_lcrc(b, 14) != 32'hD1BB_79C7)
    error($sformatf("lcrc of 14 zero bytes %h", ref_lcrc(b, 14)));
  b = '{8'hA5, 8'h4D, 8'hCA};
  if (ref_lcrc(b, 3) != 32'h1E94_5C7F) error($sformatf("lcrc of three bytes %h", ref_lcrc(b, 3)));
  b = '{8'h00, 8'h00, 8'h00, 8'h00};
  if (ref_dllp_crc(b) != 16'h62B3) error($sformatf("crc of Ack 0 %h", ref_dllp_crc(b)));
  b = '{8'h40, 8'h01, 8'h00, 8'h20};
  if (ref_dllp_crc(b) != 16'h97F8) error($sformatf("crc of InitFC1-P %h", ref_dllp_crc(b)));
  b = '{8'h10, 8'h00, 8'h0A, 8'hBC};
  if (ref_dllp_crc(b) != 16'hCA7B) error($sformatf("crc of Nak %h", ref_dllp_crc(b)));

  for (int round = 0; round < 300; round++) begin
    bytes_t tlp;
    int seq = $urandom_range(0, SEQ_SPACE - 1);
    logic [31:0] word = $urandom;
    repeat ($urandom_range(12, 80)) tlp.push_back(8'($urandom));
    packet = tlp_packet(12'(seq), tlp, 1'b0, 1'b0);
    if (packet != link_packet(seq, tlp, 1'b0, 1'b0))
      error($sformatf("tlp packet of seq %0d: %s", seq, hex_bytes(packet, packet.size())));
    packet = tlp_packet(12'(seq), tlp, 1'b0, 1'b1);
    if (packet != link_packet(seq, tlp, 1'b0, 1'b1)) error("nullified packet");
    packet = dllp_packet(word, 1'b0);
    if (packet != dllp_bytes(word[31:24], word[23:16], word[15:8], word[7:0]))
      error($sformatf("dllp packet of %h: %s", word, hex_bytes(packet, 6)));
  end
  packet = dllp_packet(dllp_fc(DLLP_INIT_FC1, 0, 8'd4, 12'd32), 1'b0);
  if (packet[0] != 8'h40 || packet[1] != 8'h01 || packet[2] != 8'h00 || packet[3] != 8'h20)
    error("InitFC1 layout");
  packet = dllp_packet(dllp_acknak(1'b1, 12'hABC), 1'b0);
  if (packet[0] != 8'h10 || packet[2] != 8'h0A || packet[3] != 8'hBC) error("Nak layout");
endtask

// both directions at Gen3 x4 with no faults
task automatic test_traffic();
  configure_endpoint();
  fork
    bar_traffic(40);
    endpoint_traffic(40);
  join
  drain();
  if (tlps_replayed != 0 || lp[PORT].tlps_replayed != 0) error("replay on a clean link");
  if (naks_seen != 0 || lp[PORT].naks_sent != 0) error("Nak on a clean link");
  if (duplicates_seen != 0 || bad_lcrc_seen != 0 || bad_dllps_seen != 0)
    error("damaged or repeated packets on a clean link");
  if (lp[PORT].tlps_received != tlps_sent || tlps_taken != lp[PORT].tlps_sent)
    error($sformatf(
          "tlps: %0d sent, partner took %0d; partner sent %0d, %0d taken",
          tlps_sent,
          lp[PORT].tlps_received,
          lp[PORT].tlps_sent,
          tlps_taken
          ));
  if (updates_seen[0] == 0 || updates_seen[2] == 0) error("no UpdateFC from the partner");
  check_credits_returned();
endtask

// damage in both directions: each is seen as often as it was asked for and traffic survives it
task automatic test_faults();
  int naks;
  int replays;
  int duplicates;
  int taken_before;
  configure_endpoint();

  // the partner Naks a good tlp taken as damaged, and sees nullified and duplicated ones
  for (int round = 0; round < 3; round++) begin
    lp[PORT].corrupt_rx = 1;
    bar_traffic(2);
    drain();
  end
  if (lp[PORT].naks_sent != 3 || naks_seen != 3 || tlps_replayed < 3)
    error($sformatf(
          "%0d Naks sent and %0d seen, %0d tlps replayed, for 3 damaged tlps",
          lp[PORT].naks_sent,
          naks_seen,
          tlps_replayed
          ));
  nullify_next = 2;
  bar_traffic(2);
  drain();
  if (lp[PORT].nullified_received != 2)
    error($sformatf("%0d nullified tlps seen by the partner, 2 sent", lp[PORT].nullified_received));
  duplicate_next = 2;
  bar_traffic(2);
  drain();
  if (lp[PORT].duplicates_received != 2)
    error($sformatf("%0d duplicates seen by the partner, 2 sent", lp[PORT].duplicates_received));

  // a Nak of the last two tlps and a deaf block both make the partner replay, bit for bit
  hold_acks = 1'b1;
  replays = lp[PORT].tlps_replayed;
  taken_before = tlps_taken;
  for (int i = 0; i < 4; i++) ep[PORT].mem_write(64'h0000_0001_0000_0000 + 64'(16 * i), '{8'h5A});
  wait (tlps_taken == taken_before + 4);
  duplicates = duplicates_seen;
  queue_acknak(1'b1, next_rcv - 3);
  wait_clocks(200);
  if (lp[PORT].tlps_replayed - replays != 2 || duplicates_seen - duplicates != 2)
    error($sformatf(
          "a Nak of two tlps: %0d replayed, %0d duplicates seen",
          lp[PORT].tlps_replayed - replays,
          duplicates_seen - duplicates
          ));
  lp[PORT].replay_timeout = 500;
  replays = lp[PORT].tlps_replayed;
  wait_clocks(1100);
  if (lp[PORT].tlps_replayed - replays != 4)
    error($sformatf(
          "%0d tlps replayed in 1100 cycles with a 500-cycle replay timer, 4 expected",
          lp[PORT].tlps_replayed - replays
          ));
  hold_acks = 1'b0;
  drain();
  lp[PORT].replay_timeout = 4000;

  // from the partner: bad lcrcs, nullified tlps, bad dllp crcs and a Nak storm
  lp[PORT].corrupt_tx = 3;
  lp[PORT].nullify_tx = 2;
  lp[PORT].bad_dllp_crc = 2;
  endpoint_traffic(8);
  drain();
  naks = naks_seen;
  lp[PORT].nak_storm = 4;
  wait_clocks(200);
  if (bad_lcrc_seen != 3) error($sformatf("%0d bad lcrcs seen, 3 sent", bad_lcrc_seen));
  if (nullified_seen != 2) error($sformatf("%0d nullified tlps seen, 2 sent", nullified_seen));
  if (bad_dllps_seen != 2) error($sformatf("%0d bad dllps seen, 2 sent", bad_dllps_seen));
  if (naks_seen - naks != 4) error($sformatf("%0d Naks of a storm of 4", naks_seen - naks));

  // dropped and duplicated dllps at random
  lp[PORT].drop_dllp_pct = 10;
  lp[PORT].dup_dllp_pct  = 10;
  fork
    bar_traffic(10);
    endpoint_traffic(10);
  join
  lp[PORT].drop_dllp_pct = 0;
  lp[PORT].dup_dllp_pct  = 0;
  drain();
  check_credits_returned();
endtask

// retraining under traffic, link disable and training again
task automatic test_link();
  int downs;
  configure_endpoint();
  fork
    begin
      bar_traffic(10);
      endpoint_traffic(10);
    end
    begin
      wait_clocks(1500);
      lp[PORT].rate = RATE_GEN2;
      lp[PORT].width = WIDTH_X2;
      lp[PORT].retrain_request = 1'b1;
      wait_clocks(3);
      begin
        int paused = 0;
        int held_bytes = 0;
        bit drained = 1'b0;

        // the link carries nothing, so only beats it held at the start leave, one per cycle
        while (link_rate != RATE_GEN2 || link_width != WIDTH_X2) begin
          if (!link_up) error("link went down in a retrain");
          if (rx_valid && drained) error("a beat from the partner in a retrain after a gap");
          if (rx_valid) held_bytes += (rx_eop ? int'(rx_nbytes) : BEAT_BYTES) + (rx_sop ? 2 : 0);
          else drained = 1'b1;
          wait_clocks(1);
          if (++paused > 100) break;
        end
        if (held_bytes > RX_HOLD_BYTES)
          error($sformatf("%0d bytes from the partner in a retrain", held_bytes));
        if (link_rate != RATE_GEN2 || link_width != WIDTH_X2) error("retrain did not take effect");
        else if (paused < 20) error($sformatf("a retrain of %0d cycles", paused));
      end
    end
  join
  drain();
  if (lp[PORT].retrains != 1) error($sformatf("%0d retrains counted", lp[PORT].retrains));

  // a disabled link goes down and takes the partner's data link layer with it
  downs = lp[PORT].link_downs;
  link_disable = 1'b1;
  wait_clocks(4);
  if (link_up || lp[PORT].dl_active) error("link stays up while disabled");
  if (lp[PORT].link_downs != downs + 1) error("link down not counted");
  wait_clocks(200);
  if (link_up) error("link trained while disabled");
  lp[PORT].rate  = RATE_GEN3;
  lp[PORT].width = WIDTH_X4;
  link_disable   = 1'b0;
  wait_clocks(lp[PORT].train_cycles + 8);
  if (!link_up || link_rate != RATE_GEN3 || link_width != WIDTH_X4)
    error("link did not train again at Gen3 x4");
  wait_active();
  fork
    bar_traffic(5);
    endpoint_traffic(5);
  join
  drain();
  check_credits_returned();
endtask

// the partner stays within the credits it is given and advertises what it is set to
task automatic test_credits();
  int sent;
  int errors_before;
  configure_endpoint();

  // no UpdateFC from this side: exactly ADV_NPH reads reach it
  hold_updates = 1'b1;
  wait_clocks(UPDATE_CYCLES + 50);
  sent = reads_answered;
  for (int i = 0; i < ADV_NPH + 16; i++) void'(ep[PORT].mem_read(64'h0000_0001_0000_0000, 4));
  wait_clocks(3000);
  if (reads_answered - sent != ADV_NPH)
    error($sformatf(
          "%0d reads sent on %0d non-posted header credits", reads_answered - sent, ADV_NPH));
  hold_updates = 1'b0;
  drain();
  if (reads_answered - sent != ADV_NPH + 16) error("reads held after the UpdateFC");

  // small posted credits with the updates held: the partner flags a write beyond them
  rst_n = 1'b0;
  lp[PORT].adv_hdr[0] = 4;
  lp[PORT].adv_data[0] = 16;
  start_link(RATE_GEN3, WIDTH_X4);
  configure_endpoint();
  for (int i = 0; i < 4; i++) block_write(64 * i, 16);
  drain();
  check_credits_returned();
  lp[PORT].hold_updates[0] = 1'b1;
  wait_clocks(UPDATE_CYCLES + 50);
  ignore_credits = 1'b1;
  errors_before  = wk_tb_pkg::errors;
  for (int i = 0; i < 5; i++) block_write(64 * i, 4);
  wait_clocks(500);
  ignore_credits = 1'b0;
  if (wk_tb_pkg::errors - errors_before != 1)
    error($sformatf(
          "%0d credit errors from the partner for one write beyond its credits",
          wk_tb_pkg::errors - errors_before
          ));
  else begin
    $display("the credit error above is expected");
    wk_tb_pkg::errors = errors_before;
  end
endtask

// bytes per cycle on the link, framing included, against the lane rate
task automatic test_pace();
  int lane_rate[3] = '{651, 1302, 2564};
  for (int step = 0; step < 3; step++) begin
    wk_rate_e rate = wk_rate_e'(step);
    wk_width_e width = step == 2 ? WIDTH_X4 : WIDTH_X1;
    int expected = lane_rate[step] * (step == 2 ? 4 : 1);
    longint unsigned rx_start;
    longint unsigned tx_start;
    int rx_rate;
    int tx_rate;
    rst_n = 1'b0;
    lp[PORT].adv_hdr[0] = 0;
    lp[PORT].adv_data[0] = 0;
    start_link(rate, width);
    configure_endpoint();
    for (int i = 0; i < (step == 2 ? 300 : 60); i++) begin
      bytes_t payload;
      repeat (128) payload.push_back(8'($urandom));
      ep[PORT].mem_write(64'h0000_0001_0000_0000 + 64'(128 * i), payload);
      block_write(128 * i, 128);
    end
    wait_clocks(300);
    rx_start = rx_link_bytes;
    tx_start = tx_link_bytes;
    wait_clocks(3000);
    rx_rate = int'((rx_link_bytes - rx_start) / 3);
    tx_rate = int'((tx_link_bytes - tx_start) / 3);
    $display("rate %0d width %0d: %0d and %0d thousandths of a byte per cycle, lanes carry %0d",
             rate, width, rx_rate, tx_rate, expected);
    if (rx_rate > expected * 101 / 100 || rx_rate < expected * 9 / 10)
      error($sformatf("partner sends %0d, link carries %0d", rx_rate, expected));
    if (tx_rate > expected * 101 / 100 || tx_rate < expected * 9 / 10)
      error($sformatf("partner takes %0d, link carries %0d", tx_rate, expected));
    drain();
  end
endtask

initial begin
  link_disable = 1'b0;
  link_retrain = 1'b0;
  hold_acks = 1'b0;
  hold_updates = 1'b0;
  ignore_credits = 1'b0;
  block_tag = 0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
  wait_clocks(1);
  start_link(RATE_GEN3, WIDTH_X4);

  case (test_name)
    "crc": test_crc();
    "traffic": test_traffic();
    "faults": test_faults();
    "link": test_link();
    "credits": test_credits();
    "pace": test_pace();
    default: $fatal(1, "unknown test %s", test_name);
  endcase

  $display("%0s: %0d tlps sent, %0d replayed, %0d taken; partner sent %0d, replayed %0d", test_name,
           tlps_sent, tlps_replayed, tlps_taken, lp[PORT].tlps_sent, lp[PORT].tlps_replayed);
  if (wk_tb_pkg::errors == 0) $display("TEST PASSED");
  else $fatal(1, "TEST FAILED: %0s, %0d errors", test_name, wk_tb_pkg::errors);
  $finish;
end
