package wk_rc_split_cpl_case_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;
  import wk_rc_link_case_pkg::*;

  // gen3 x4 in bytes per core cycle, and the link bytes of a tlp besides its header and payload
  // (the four-byte STP token and the LCRC)
  localparam real GEN3_X4_BYTES = 10.256;
  localparam int TLP_FRAME_BYTES = 8;

  // error status and discard counters of a root port
  localparam int COUNTER_OFFSETS[6] = '{'h108, 'h134, 'h138, 'h13C, 'h140, 'h144};

  // completions split into short-ended pieces, arriving back to back at the link rate
  class wk_rc_split_cpl_case extends wk_rc_link_case;
    static logic [31:0] counters[NUM_ROOT_PORTS][6];

    // entries of port 7's table held by reads whose completion never reached the requester
    static int stuck;

    static task take_counters(int port);
      foreach (COUNTER_OFFSETS[k]) cpu.port_read(port, COUNTER_OFFSETS[k], counters[port][k]);
    endtask

    static task check_counters(int port, string what);
      string names[6] = '{
          "ERR_STATUS",
          "DISCARD_POSTED",
          "DISCARD_NONPOSTED",
          "DISCARD_COMPLETION",
          "DISCARD_REPLAY",
          "DISCARD_UNCORRECTABLE"
      };
      foreach (COUNTER_OFFSETS[k]) begin
        logic [31:0] value;
        cpu.port_read(port, COUNTER_OFFSETS[k], value);
        if (value != counters[port][k])
          error($sformatf(
                "port %0d %s went from %h to %h over %s",
                port,
                names[k],
                counters[port][k],
                value,
                what
                ));
        counters[port][k] = value;
      end
    endtask

    // the pieces that the splitting rule makes of a completion of the bytes [first, last)
    static function void expected_pieces(logic [7:0] tag, longint unsigned first,
                                         longint unsigned last, int mps, int rcb,
                                         ref string pieces[$]);
      longint unsigned next = first;
      while (next < last) begin
        longint unsigned piece_end = cpl_piece_end(next, last, mps, rcb);
        longint unsigned bytes = ((piece_end + 3) & ~longint'(3)) - (next & ~longint'(3));
        pieces.push_back($sformatf("%h:%0d@%h/%0d", tag, bytes, 7'(next), last - next));
        next = piece_end;
      end
    endfunction

    static function int payload_credits(int offset, int count);
      return (((offset + count + 3) & ~3) - (offset & ~3) + 15) / 16;
    endfunction

    // One wave of reads from port 2's device to port 7's device, read i taking shape i modulo
    // the shape count. Port 7's device holds every read until all are in, then answers each
    // with one completion, all queued at once so they reach the block back to back. The wave
    // is as large as port 7's table and its completion credits allow.
    static task completion_wave(string what, int base, int offsets[], int sizes[],
                                output bit usable);
      int requester = 2;
      int completer = 7;
      int read_mark = ep[completer].received.size();
      int cpl_mark = ep[requester].received.size();
      int taken = ep[completer].peer_reads_taken;
      int period = lp[completer].update_period;
      int credits = 0;
      int reads;
      int rcb;
      int missing = 0;
      int bad_data = 0;
      int wrong_fields = 0;
      string missing_list = "";
      longint unsigned start;
      longint unsigned first_done;
      longint unsigned link_bytes = 0;
      int worst_excess = -1000;
      int worst_index = 0;
      logic [31:0] link_control;
      wk_ep_req reqs[$];
      wk_ep_req by_tag[int];
      wk_tlp sent[$];
      string expected[$];
      string seen[$];
      bit all_done;

      usable = 1'b1;
      cpu.port_read(requester, 'h070, link_control);
      rcb = link_control[3] ? 128 : 64;
      foreach (sizes[i])
        if (payload_credits(offsets[i], sizes[i]) > credits)
          credits = payload_credits(offsets[i], sizes[i]);
      reads = PEER_TABLE_ENTRIES - stuck;
      if (reads > ADV_CPLD / credits) reads = ADV_CPLD / credits;
      if (reads > ADV_CPLH) reads = ADV_CPLH;

      // the reads, all in port 7's table before any is answered
      for (int i = 0; i < reads; i++) begin
        int shape = i % sizes.size();
        wk_ep_req req = ep[requester].mem_read(bar2(completer, base + 'h200 * i + offsets[shape]),
                                               sizes[shape]);
        reqs.push_back(req);
        by_tag[int'(req.tlp.tag())] = req;
      end
      start = cycle;
      while (ep[completer].peer_reads_taken - taken < reads && cycle - start < 10000) @(tick);
      if (ep[completer].peer_reads_taken - taken != reads) begin
        error($sformatf(
              "%s: %0d of %0d reads reached port %0d's device",
              what,
              ep[completer].peer_reads_taken - taken,
              reads,
              completer
              ));
        usable = 1'b0;
        return;
      end

      // The partner's Ack and UpdateFC for the reads go out first, and its periodic UpdateFC is
      // held off while the completions are sent, so that nothing separates them on the link.
      repeat (64) @(tick);
      lp[completer].update_period = 1 << 30;
      for (int i = read_mark; i < ep[completer].received.size(); i++) begin
        wk_tlp read = ep[completer].received[i];
        wk_ep_req req;
        if (read.kind() != KIND_MRD || read.req_id() != ep[requester].id()) continue;
        req = by_tag.exists(int'(read.tag())) ? by_tag[int'(read.tag())] : null;
        if (req == null || read.address() + 64'(read.first_byte_offset()) != req.addr ||
            read.request_bytes() != req.bytes_expected) begin
          error($sformatf("%s: port %0d's device got %s, which port %0d did not send", what,
                          completer, read.sprint(), requester));
          continue;
        end
        sent.push_back(device_completion(completer, req, req.addr,
                                         req.addr + 64'(req.bytes_expected)));
        ep[completer].send_raw(sent[$]);
      end

      // the completions cross the link back to back
      start = cycle;
      while (sent.size() != 0 && sent[$].rx_done == 0 && cycle - start < 20000) @(tick);
      lp[completer].update_period = period;
      if (sent.size() == 0 || sent[$].rx_done == 0) begin
        error($sformatf("%s: the completions did not leave port %0d's partner", what, completer));
        usable = 1'b0;
        return;
      end
      for (int i = 1; i < sent.size(); i++) begin
        int link_time = int'($ceil(real'(sent[i].b.size() + TLP_FRAME_BYTES) / GEN3_X4_BYTES));
        int excess = int'(sent[i].rx_done - sent[i-1].rx_done) - link_time;
        link_bytes += 64'(sent[i].b.size() + TLP_FRAME_BYTES);
        if (excess > worst_excess) begin
          worst_excess = excess;
          worst_index  = i;
        end
      end
      first_done = sent[0].rx_done;
      $display("%s: %0d completions of up to %0d data credits, RCB %0d, at %.2f bytes per cycle",
               what, sent.size(), credits, rcb,
               sent.size() > 1 ? real'(link_bytes) / real'(sent[$].rx_done - first_done) : 0.0);
      if (worst_excess > 2)
        error($sformatf(
              "%s: completion %0d ended %0d cycles later than its link time after the one before",
              what,
              worst_index,
              worst_excess
              ));

      // every read completes
      start = cycle;
      do begin
        all_done = 1'b1;
        foreach (reqs[i]) if (!reqs[i].done) all_done = 1'b0;
        if (!all_done) @(tick);
      end while (!all_done && cycle - start < 20000);
      repeat (200) @(tick);
      foreach (reqs[i]) begin
        if (!reqs[i].done) begin
          missing++;
          if (missing <= 4)
            missing_list = {
              missing_list,
              $sformatf(
                  " read %0d (tag %h, %0d bytes at %h) got%s,",
                  i,
                  reqs[i].tlp.tag(),
                  reqs[i].bytes_expected,
                  reqs[i].addr[6:0],
                  completion_pieces(requester, cpl_mark, reqs[i].tlp.tag())
              )
            };
          ep[requester].give_up(reqs[i]);
          continue;
        end
        if (reqs[i].failed || reqs[i].data.size() != reqs[i].bytes_expected) bad_data++;
        else
          for (int k = 0; k < reqs[i].data.size(); k++)
            if (reqs[i].data[k] != ep[completer].peek(reqs[i].addr + 64'(k))) begin
              bad_data++;
              break;
            end
      end
      stuck += missing;
      if (missing != 0)
        error($sformatf(
              "%s: %0d of %0d reads never completed at port %0d:%s",
              what,
              missing,
              reqs.size(),
              requester,
              missing_list
              ));
      if (bad_data != 0)
        error($sformatf("%s: %0d reads completed in error or with wrong data", what, bad_data));

      // the pieces at port 2, in the order the completions were sent
      foreach (sent[i]) begin
        wk_ep_req req = by_tag[int'(sent[i].cpl_tag())];
        expected_pieces(sent[i].cpl_tag(), req.addr, req.addr + 64'(req.bytes_expected), 128, rcb,
                        expected);
      end
      for (int i = cpl_mark; i < ep[requester].received.size(); i++) begin
        wk_tlp tlp = ep[requester].received[i];
        if (tlp.kind() != KIND_CPL) continue;
        if (tlp.cpl_id() != ep[completer].id() || tlp.status() != CPL_SC ||
            tlp.cpl_req_id() != ep[requester].id())
          wrong_fields++;
        seen.push_back($sformatf(
                       "%h:%0d@%h/%0d",
                       tlp.cpl_tag(),
                       4 * tlp.length_dw(),
                       tlp.lower_addr(),
                       tlp.byte_count()
                       ));
      end
      if (wrong_fields != 0)
        error($sformatf(
              "%s: %0d pieces at port %0d with another completer ID, requester ID or status",
              what,
              wrong_fields,
              requester
              ));
      begin
        int i = 0;
        while (i < expected.size() && i < seen.size() && expected[i] == seen[i]) i++;
        if (i < expected.size() || i < seen.size())
          error($sformatf(
                "%s: %0d pieces reached port %0d, expected %0d, and piece %0d (tag:bytes@lower address/byte count) is %s, expected %s",
                what,
                seen.size(),
                requester,
                expected.size(),
                i,
                i < seen.size() ? seen[i] : "missing",
                i < expected.size() ? expected[i] : "none"
                ));
      end

      check_credits_back(completer, what);
      check_counters(requester, what);
      check_counters(completer, what);
    endtask

    static task set_rcb(int port, bit rcb_128);
      logic [31:0] control;
      cpu.port_read(port, 'h070, control);
      control[3] = rcb_128;
      cpu.port_write(port, 'h070, {16'h0, control[15:0]});
    endtask

    // Port 2 at MPS 128 takes completions from port 7's device at MPS 512, each of which the
    // block splits into pieces, with both links at Gen3 x4.
    static task test_split_cpl_stream_link_rate();
      int requester = 2;
      int completer = 7;
      logic [31:0] value;
      bit usable = 1'b1;
      string hand[$];
      stuck = 0;
      setup(2);
      cpu.port_read(requester, 'h068, value);
      cpu.port_write(requester, 'h068, {16'h0, value[15:0] & 16'hFF1F});
      set_rcb(requester, 1'b1);
      wait_idle(20000);
      ref_model.settle_mps();
      check_credits_back(completer, "enumeration");
      foreach (lp[p]) if (p == requester || p == completer) begin
        cpu.port_read(p, 'h070, value);
        if (value[19:16] != 4'd3 || value[25:20] != 6'd4 || !value[29])
          error($sformatf("port %0d Link Status %h, expected Gen3 x4 in DL_Active", p,
                          value[31:16]));
      end

      // the rule worked by hand for the first wave
      expected_pieces(8'h00, 'h7C, 'h7C + 136, 128, 128, hand);
      if (hand.size() != 3 || hand[0] != "00:4@7c/136" || hand[1] != "00:128@00/132" ||
          hand[2] != "00:4@00/4")
        error($sformatf("the expected pieces of 136 bytes at 7Ch are %p", hand));

      foreach (lp[p]) take_counters(p);
      ep[completer].drop_requests = 1'b1;

      // RCB 128: pieces of a few bytes, 128 bytes and a few bytes
      completion_wave("136 bytes at 7Ch, RCB 128", 'h00000, '{'h7C}, '{136}, usable);
      if (usable) completion_wave("140 bytes at 7Ch, RCB 128", 'h10000, '{'h7C}, '{140}, usable);
      if (usable) completion_wave("144 bytes at 74h, RCB 128", 'h20000, '{'h74}, '{144}, usable);
      if (usable)
        completion_wave("mixed sizes, RCB 128", 'h30000, '{'h7D, 'h7E, 'h7F, 'h7C, 'h78},
                        '{135, 138, 133, 132, 160}, usable);
      if (usable)
        completion_wave("136 bytes at 7Ch between reads of 4 bytes, RCB 128", 'h70000,
                        '{'h7C, 'h10}, '{136, 4}, usable);

      // RCB 64: the first piece runs to the second 64-byte boundary
      if (usable) set_rcb(requester, 1'b0);
      if (usable) completion_wave("136 bytes at 7Ch, RCB 64", 'h40000, '{'h7C}, '{136}, usable);
      if (usable) completion_wave("200 bytes at 7Ch, RCB 64", 'h50000, '{'h7C}, '{200}, usable);
      if (usable)
        completion_wave("mixed sizes, RCB 64", 'h60000, '{'h3C, 'h7D, 'h41}, '{132, 135, 190},
                        usable);
      ep[completer].drop_requests = 1'b0;

      foreach (lp[p]) if (p != requester && p != completer) check_counters(p, "the test");
      if (stuck != 0)
        $display("%0d completions were lost, and their reads were given up", stuck);
    endtask
  endclass

endpackage
