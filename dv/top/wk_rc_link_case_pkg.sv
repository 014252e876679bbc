package wk_rc_link_case_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;

  // cycles after idle for the last UpdateFC of each class to reach the partner
  localparam longint unsigned UPDATE_SETTLE = 4096 + 256;

  // Every link_disable stays high for 8192 cycles after rst_n rises, and the partner then
  // trains in 40 cycles and needs a few hundred for flow-control initialization.
  localparam longint unsigned LINK_HOLD_CYCLES = 8192;
  localparam longint unsigned LINK_RETURN_BOUND = LINK_HOLD_CYCLES + 1024;

  // receive-side cases of the root ports: splitting at the link rate, rejected requests, the
  // forwarded-request tables and resets that leave the links up
  class wk_rc_link_case extends wk_rc_corner;

    // Credits the partner still misses from the block, class by class, once the block holds
    // nothing from the port. Empty when the limits are the advertised ones plus all use.
    static function string credit_gap(int port);
      int adv_hdr[3] = '{ADV_PH, ADV_NPH, ADV_CPLH};
      int adv_data[3] = '{ADV_PD, ADV_NPD, ADV_CPLD};
      string gap = "";
      for (int c = 0; c < 3; c++) begin
        int hdr = (lp[port].block_limit_hdr[c] - lp[port].block_used_hdr[c] + 256) % 256;
        int data = (lp[port].block_limit_data[c] - lp[port].block_used_data[c] + 4096) % 4096;
        if ((adv_hdr[c] != 0 && hdr != adv_hdr[c]) || (adv_data[c] != 0 && data != adv_data[c]))
          gap = {
            gap,
            $sformatf(
                " class %0d has %0d/%0d credits free of %0d/%0d", c, hdr, data, adv_hdr[c], adv_data[c]
            )
          };
      end
      return gap;
    endfunction

    static function bit starts_with(string text, string prefix);
      return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
    endfunction

    static task check_credits_back(int port, string what);
      longint unsigned start = cycle;
      while (credit_gap(port) != "" && cycle - start < UPDATE_SETTLE) @(tick);
      if (credit_gap(port) != "")
        error($sformatf("port %0d after %s:%s", port, what, credit_gap(port)));
    endtask

    // a request from the device that the endpoint tracks like its own
    static function wk_ep_req send_tracked(int port, wk_tlp tlp, int bytes);
      wk_ep_req req = new();
      int tag = ep[port].alloc_tag();
      tlp.b[6] = 8'(tag);
      req.tlp = tlp;
      req.bytes_expected = bytes;
      ep[port].outstanding[tag] = req;
      ep[port].send_raw(tlp);
      return req;
    endfunction

    // MWr pieces that reached a port inside [addr, addr + count), from index mark on
    static function void pieces_in(int port, int mark, logic [63:0] addr, int count,
                                   ref wk_tlp pieces[$]);
      pieces.delete();
      for (int i = mark; i < ep[port].received.size(); i++) begin
        wk_tlp tlp = ep[port].received[i];
        if (tlp.kind() == KIND_MWR && tlp.address() + 64'(4 * tlp.length_dw()) > addr &&
            tlp.address() < addr + 64'(count))
          pieces.push_back(tlp);
      end
    endfunction

    // the pieces carry the lengths given, in address order, and the device holds the data
    static task check_split_write(int port, int mark, logic [63:0] addr, const ref bytes_t data,
                                  input int lengths[]);
      wk_tlp pieces[$];
      string seen = "";
      bit wrong = 1'b0;
      pieces_in(port, mark, addr, data.size(), pieces);
      foreach (pieces[i]) seen = {seen, $sformatf(" %0d", 4 * pieces[i].length_dw())};
      if (pieces.size() != lengths.size()) wrong = 1'b1;
      else
        foreach (pieces[i])
          if (4 * pieces[i].length_dw() != lengths[i] + (i == 0 ? int'(addr[1:0]) : 0) &&
              4 * pieces[i].length_dw() != ((lengths[i] + 3) & ~3))
            wrong = 1'b1;
          else if (i > 0 && pieces[i].address() <= pieces[i-1].address()) wrong = 1'b1;
      if (wrong)
        error($sformatf(
              "port %0d: %0d-byte write at %h arrived as pieces of%s bytes, expected %p",
              port,
              data.size(),
              addr,
              seen,
              lengths
              ));
      foreach (data[i])
        if (ep[port].peek(addr + 64'(i)) != data[i]) begin
          error($sformatf(
                "port %0d: byte %0d of the %0d-byte write at %h is %h, expected %h",
                port,
                i,
                data.size(),
                addr,
                ep[port].peek(addr + 64'(i)),
                data[i]
                ));
          break;
        end
    endtask

    static function bit credits_used(int port, int c, int hdr_before, int data_before, int hdr,
                                     int data);
      return (lp[port].block_used_hdr[c] - hdr_before + 256) % 256 == hdr &&
          (lp[port].block_used_data[c] - data_before + 4096) % 4096 == data;
    endfunction

    // one write from port 7 at the link rate, its pieces at the egress and its credits
    static task split_write(int dst, logic [63:0] addr, int count, int seed, int lengths[]);
      bytes_t data = pattern(count, seed);
      int mark = ep[dst].received.size();
      int hdr_before = lp[7].block_used_hdr[0];
      int data_before = lp[7].block_used_data[0];
      ep[7].mem_write(addr, data);
      wait_idle(20000);
      check_split_write(dst, mark, addr, data, lengths);
      if (!credits_used(7, 0, hdr_before, data_before, 1, (count + int'(addr[1:0]) + 15) / 16))
        error($sformatf("the %0d-byte write at %h left port 7 as more than one tlp", count, addr));
      check_credits_back(7, $sformatf("the %0d-byte write at %h", count, addr));
    endtask

    // A completion from port 7 toward port 2 for a read the test answers itself. The payload
    // starts at the dword of lower_addr and ends at last, an address within the read.
    static function wk_tlp device_completion(int port, wk_ep_req req, longint unsigned first,
                                             longint unsigned last);
      longint unsigned request_end = req.addr + 64'(req.bytes_expected);
      bytes_t payload;
      for (longint unsigned a = first & ~longint'(3); a < ((last + 3) & ~longint'(3)); a++)
        payload.push_back(ep[port].peek(a));
      return completion(ep[port].id(), CPL_SC, int'(request_end - first), req.tlp.req_id(),
                        req.tlp.tag(), first[6:0], payload, 1'b0, 1'b0);
    endfunction

    // pieces of the completions that reached the requester for one tag, from index mark on
    static function string completion_pieces(int port, int mark, logic [7:0] tag);
      string seen = "";
      for (int i = mark; i < ep[port].received.size(); i++) begin
        wk_tlp tlp = ep[port].received[i];
        if (tlp.kind() == KIND_CPL && tlp.cpl_tag() == tag)
          seen = {
            seen,
            $sformatf(" %0d@%h/%0d", 4 * tlp.length_dw(), tlp.lower_addr(), tlp.byte_count())
          };
      end
      return seen;
    endfunction

    // Writes and completions above the egress MPS arrive at the link rate from a port at MPS 512
    // and leave port 2 at MPS 128 in pieces, and each returns its own credits.
    static task test_split_link_rate();
      logic [31:0] control;
      setup(2);
      cpu.port_read(2, 'h068, control);
      cpu.port_write(2, 'h068, control & 32'hFFFF_FF1F);
      cpu.port_read(1, 'h068, control);
      cpu.port_write(1, 'h068, control & 32'hFFFF_FF1F);
      cpu.port_read(2, 'h070, control);
      if (control[3]) error("port 2 RCB is not 64 bytes after enumeration");
      wait_idle(20000);
      ref_model.settle_mps();
      check_credits_back(7, "enumeration");

      // the example of the splitting rule, with a four-dword header, and one piece less
      split_write(2, bar2(2, 'h1004), 512, 1, '{124, 128, 128, 128, 4});
      split_write(2, bar2(2, 'h2004), 508, 2, '{124, 128, 128, 128});
      split_write(2, bar0(2, 'h3004), 512, 3, '{124, 128, 128, 128, 4});

      // The completion example of the splitting rule. Port 7's device leaves the read to the
      // test, which sends its first completion with 512 bytes of payload from Lower Address 66h.
      begin
        wk_ep_req req;
        int mark = ep[2].received.size();
        longint unsigned next;
        longint unsigned last;
        ep[7].drop_requests = 1'b1;
        req = ep[2].mem_read(bar0(7, 'h466), 2000);
        while (ep[7].peer_reads_taken == 0) @(tick);
        ep[7].drop_requests = 1'b0;
        next = bar0(7, 'h466);
        last = next + 2000;
        while (next < last) begin
          longint unsigned piece_end = (next & ~longint'(3)) + 512;
          if (piece_end > last) piece_end = last;
          ep[7].send_raw(device_completion(7, req, next, piece_end));
          next = piece_end;
        end
        wait_idle(30000);
        if (!req.done || req.failed || req.data.size() != 2000)
          error($sformatf(
                "2000-byte read from port 2 through port 7: done %0d failed %0d with %0d bytes",
                req.done,
                req.failed,
                req.data.size()
                ));
        else
          for (int i = 0; i < 2000; i++)
            if (req.data[i] != ep[7].peek(bar0(7, 'h466) + 64'(i))) begin
              error($sformatf("2000-byte read from port 7: byte %0d differs", i));
              break;
            end
        if (!starts_with(completion_pieces(2, mark, req.tlp.tag()),
                         " 92@66/2000 128@40/1910 128@40/1782 128@40/1654 36@40/1526"))
          error($sformatf(
                "the 512-byte completion at Lower Address 66h reached port 2 as%s",
                completion_pieces(2, mark, req.tlp.tag())
                ));
        check_credits_back(7, "the completions of the 2000-byte read");
      end

      // a 435-byte read answered by one completion of 436 bytes at Lower Address 6Dh
      begin
        wk_ep_req req;
        int mark = ep[2].received.size();
        req = ep[2].mem_read(bar0(7, 'h86D), 435);
        wait_idle(20000);
        if (!req.done || req.failed || req.data.size() != 435)
          error($sformatf(
                "435-byte read from port 2 through port 7: done %0d failed %0d with %0d bytes",
                req.done,
                req.failed,
                req.data.size()
                ));
        if (completion_pieces(2, mark, req.tlp.tag()) != " 84@6d/435 128@40/352 128@40/224 96@40/96")
          error($sformatf(
                "the 436-byte completion at Lower Address 6Dh reached port 2 as%s",
                completion_pieces(2, mark, req.tlp.tag())
                ));
        check_credits_back(7, "the 436-byte completion");
      end

      // a split write followed at once by a write that is not split
      begin
        int first_sizes[3] = '{196, 184, 184};
        int second_sizes[3] = '{163, 112, 64};
        int second_ports[3] = '{6, 3, 4};
        for (int i = 0; i < 3; i++) begin
          bytes_t first = pattern(first_sizes[i], 10 + i);
          bytes_t second = pattern(second_sizes[i], 20 + i);
          int first_mark = ep[1].received.size();
          int second_mark = ep[second_ports[i]].received.size();
          logic [63:0] first_addr = bar0(1, 'h3C8 + 'h400 * i);
          logic [63:0] second_addr = bar0(second_ports[i], 'h5000 + 'h200 * i);
          ep[7].mem_write(first_addr, first);
          ep[7].mem_write(second_addr, second);
          wait_idle(20000);
          if (first_sizes[i] == 196) check_split_write(1, first_mark, first_addr, first, '{56, 128, 12});
          else check_split_write(1, first_mark, first_addr, first, '{56, 128});
          check_split_write(second_ports[i], second_mark, second_addr, second, '{second_sizes[i]});
          check_credits_back(7, $sformatf(
                             "the %0d-byte and %0d-byte writes", first_sizes[i], second_sizes[i]));
        end
      end
    endtask

    // every kind of rejected non-posted request from port 5's device, then more than the
    // non-posted header credits it was given, and a read behind them
    static task test_ur_credit_return();
      int port = 5;
      wk_ep_req rejected[$];
      logic [63:0] own;
      setup(0);
      own = bar0(port, 'h100);
      wait_idle(20000);
      check_credits_back(port, "enumeration");

      for (int round = 0; round < 5; round++) begin
        wk_tlp tlp;
        bytes_t operand = pattern(4, round);
        tlp = new_header(FMT_3DW_NODATA, TYPE_IO, 1, 1'b0, 1'b0, ep[port].id(), 8'h00);
        tlp.b[7] = 8'h0F;
        set_address(tlp, 64'h1000 + 64'(4 * round));
        rejected.push_back(send_tracked(port, tlp, 4));

        tlp = mem_read(own + 64'(64 * round), 64, ep[port].id(), 8'h00, 1'b0, 1'b0);
        rejected.push_back(send_tracked(port, tlp, 64));

        tlp = new_header(FMT_3DW_NODATA, TYPE_MEM_LOCKED, 1, 1'b0, 1'b0, ep[port].id(), 8'h00);
        tlp.b[7] = 8'h0F;
        set_address(tlp, bar0(2, 'h200 + 'h80 * round));
        rejected.push_back(send_tracked(port, tlp, 4));

        tlp = new_header(FMT_3DW_DATA, TYPE_FETCH_ADD, 1, 1'b0, 1'b0, ep[port].id(), 8'h00);
        tlp.b[7] = 8'h0F;
        set_address(tlp, bar0(3, 'h300 + 4 * round));
        foreach (operand[i]) tlp.b.push_back(operand[i]);
        rejected.push_back(send_tracked(port, tlp, 4));

        tlp = cfg_request(1'b0, 1'b0, 8'h03, 5'd0, 3'd0, 'h000, 4'hF, 32'h0, ep[port].id(), 8'h00);
        rejected.push_back(send_tracked(port, tlp, 4));

        tlp = mem_read(host_addr(port, 'h100 + 64 * round), 16, ep[port].id(), 8'h00, 1'b0, 1'b0);
        set_poisoned(tlp, 1'b1);
        rejected.push_back(send_tracked(port, tlp, 16));
      end
      wait_idle(20000);
      foreach (rejected[i])
        if (!rejected[i].done || rejected[i].status != CPL_UR)
          error($sformatf(
                "port %0d: %s got no ur completion (done %0d status %0d)",
                port,
                rejected[i].tlp.sprint(),
                rejected[i].done,
                rejected[i].status
                ));
      check_credits_back(port, "30 rejected non-posted requests");

      // with one header credit lost per rejected request, no read gets through after 64
      rejected.delete();
      for (int i = 0; i < 72; i++) begin
        wk_tlp tlp = mem_read(own + 64'(8 * i), 8, ep[port].id(), 8'h00, 1'b0, 1'b0);
        rejected.push_back(send_tracked(port, tlp, 8));
      end
      wait_idle(40000);
      begin
        int answered = 0;
        foreach (rejected[i]) if (rejected[i].done && rejected[i].status == CPL_UR) answered++;
        if (answered != rejected.size())
          error($sformatf(
                "port %0d: %0d of %0d reads in its own window got a ur completion",
                port,
                answered,
                rejected.size()
                ));
      end
      begin
        bytes_t data = pattern(64, 7);
        wk_ep_req peer;
        wk_ep_req host;
        bytes_t seen;
        ep[port].mem_write(bar0(1, 'h600), data);
        peer = ep[port].mem_read(bar0(1, 'h600), 64);
        host = ep[port].mem_read(host_addr(port, 'h800), 32);
        wait_idle(20000);
        seen = peer.data;
        if (!peer.done || peer.failed || bytes_diff(seen, data) != "")
          error($sformatf(
                "port %0d peer read after the rejected requests: done %0d failed %0d",
                port,
                peer.done,
                peer.failed
                ));
        if (!host.done || host.failed)
          error($sformatf(
                "port %0d host read after the rejected requests: done %0d failed %0d",
                port,
                host.done,
                host.failed
                ));
      end
      check_credits_back(port, "102 rejected non-posted requests");
    endtask

    // Completions for reads of a port whose link went down are discarded at it, and free their
    // entries in the target's forwarded-request table with ageing off.
    static task test_peer_cpl_blocked_requester();
      int requester = 2;
      int target = 5;
      int other = 6;
      wk_ep_req early[$];
      wk_ep_req later[$];
      logic [31:0] value;
      longint unsigned start;
      setup(0);
      cpu.reg_write('h0A0, 32'h0);
      ep[target].cpl_delay = 500;
      for (int i = 0; i < 8; i++) early.push_back(ep[requester].mem_read(bar0(target, 'h100 + 16 * i), 16));
      start = cycle;
      while (ep[target].peer_reads_taken < 8 && cycle - start < 5000) @(tick);
      if (ep[target].peer_reads_taken < 8)
        error($sformatf("only %0d of 8 reads reached port %0d", ep[target].peer_reads_taken, target));
      ep[target].drop_requests = 1'b1;
      lp[requester].train = 1'b0;
      repeat (1200) @(tick);

      // the 8 answers have been discarded at the blocked requester by now
      for (int i = 0; i < PEER_TABLE_ENTRIES; i++)
        later.push_back(ep[other].mem_read(bar0(target, 'h1000 + 16 * i), 16));
      start = cycle;
      while (ep[target].peer_reads_taken < 8 + PEER_TABLE_ENTRIES && cycle - start < 10000) @(tick);
      if (ep[target].peer_reads_taken != 8 + PEER_TABLE_ENTRIES)
        error($sformatf(
              "%0d of port %0d's %0d reads entered port %0d's table after 8 completions were discarded",
              ep[target].peer_reads_taken - 8,
              other,
              PEER_TABLE_ENTRIES,
              target
              ));
      cpu.port_read(requester, 'h13C, value);
      if (value != 32'd8)
        error($sformatf("port %0d DISCARD_COMPLETION %0d, expected 8", requester, value));

      // the table answers each of port 6's reads once when port 5's link goes down
      lp[target].train = 1'b0;
      repeat (3000) @(tick);
      foreach (later[i])
        if (!later[i].done || later[i].status != CPL_UR)
          error($sformatf(
                "port %0d read %0d: done %0d status %0d, expected a ur answer",
                other,
                i,
                later[i].done,
                later[i].status
                ));
      cpu.port_read(target, 'h138, value);
      if (value != 32'(PEER_TABLE_ENTRIES))
        error($sformatf(
              "port %0d DISCARD_NONPOSTED %0d, expected %0d", target, value, PEER_TABLE_ENTRIES));
    endtask

    // A block reset in mid-traffic while the physical layer keeps every link up and the link
    // partners stay in DL_Active. The block takes each link down and back by itself.
    static task test_reset_block_links_up();
      wk_axi_txn first;
      int downs[NUM_ROOT_PORTS];
      longint unsigned released;
      longint unsigned returned[NUM_ROOT_PORTS];
      bit all_back = 1'b0;
      setup(0);
      start_traffic(5, 4);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        void'(cpu.start_read(bar0(p, 'h100), 7, 4, 2'd1, p));
      repeat (240) @(tick);

      partners_kept = 1'b1;
      foreach (downs[p]) downs[p] = lp[p].link_downs;
      reset_request = 1'b1;
      repeat (4) @(tick);
      reset_request = 1'b0;
      @(tick);
      released = cycle;
      first = cpu.start_read(REG_BASE + 64'h014, 0, 2, 2'd1, 9);
      cpu.wait_txn(first);
      if (first.data[0][31:0] != 32'h0000_C350)
        error("CPL_TIMEOUT not at its reset value after the block reset");

      // each link goes down once and returns
      foreach (returned[p]) returned[p] = 0;
      while (!all_back && cycle - released < LINK_RETURN_BOUND) begin
        all_back = 1'b1;
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          if (returned[p] == 0 && lp[p].link_downs > downs[p] && lp[p].dl_active)
            returned[p] = cycle;
          if (returned[p] == 0) all_back = 1'b0;
        end
        @(tick);
      end
      partners_kept = 1'b0;
      if (!all_back) begin
        string late = "";
        for (int p = 0; p < NUM_ROOT_PORTS; p++)
          if (returned[p] == 0)
            late = {
              late,
              $sformatf(
                  " %0d (%0d link downs, partner in DL_Active %0d)",
                  p,
                  lp[p].link_downs - downs[p],
                  lp[p].dl_active
              )
            };
        error($sformatf(
              "ports%s not back %0d cycles after the block reset", late, LINK_RETURN_BOUND));
        return;
      end
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        note($sformatf("port %0d back %0d cycles after the block reset", p, returned[p] - released));
        if (returned[p] - released < LINK_HOLD_CYCLES)
          error($sformatf(
                "port %0d back %0d cycles after the block reset, with link_disable still high",
                p,
                returned[p] - released
                ));
      end

      // the same traffic again, checked by the model for loss, duplicates and corruption
      cpu.enumerate(0, 1'b1, 1'b0);
      cpu.enable_devices();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) cpu_round_trip(p, 'h500, 48, 30 + p);
      start_traffic(6, 2);
      wait_idle(100000);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (ep[p].unexpected_cpl != 0)
          error($sformatf("endpoint %0d took %0d unexpected completions", p, ep[p].unexpected_cpl));
      end
    endtask

    // a read of 400 bytes that port 6's device completes in part before it is contained
    static task test_peer_ur_partial();
      int requester = 5;
      int target = 6;
      wk_ep_req req;
      wk_tlp answer = null;
      int mark;
      setup(0);
      ep[target].drop_requests = 1'b1;
      req = ep[requester].mem_read(bar0(target, 'h17), 400);
      while (ep[target].peer_reads_taken == 0) @(tick);
      ep[target].send_raw(device_completion(target, req, req.addr, bar0(target, 'h80)));
      ep[target].send_raw(device_completion(target, req, bar0(target, 'h80), bar0(target, 'h100)));
      repeat (600) @(tick);
      if (req.bytes_received != 233)
        error($sformatf("the requester took %0d bytes before the containment, expected 233",
                        req.bytes_received));
      mark = ep[requester].received.size();
      cpu.port_write(target, 'h118, 32'h1);
      wait_contained(target, 5'h1F);
      repeat (400) @(tick);
      for (int i = mark; i < ep[requester].received.size(); i++)
        if (ep[requester].received[i].kind() == KIND_CPL &&
            ep[requester].received[i].cpl_tag() == req.tlp.tag())
          answer = ep[requester].received[i];
      if (answer == null) error("no answer to the partly completed read after the containment");
      else if (answer.status() != CPL_UR || answer.byte_count() != 167 ||
               answer.lower_addr() != 7'h00 || answer.cpl_id() != port_id(target))
        error($sformatf(
              "answer %s, expected UR from port %0d with byte count 167 lower address 00",
              answer.sprint(),
              target
              ));
      release_port(target);
    endtask

    // the ur completions that reach a port since index mark, all with or all without IDO
    static task check_ido(int port, int mark, bit expected, string what);
      int seen = 0;
      for (int i = mark; i < ep[port].received.size(); i++) begin
        wk_tlp tlp = ep[port].received[i];
        if (tlp.kind() != KIND_CPL || tlp.status() != CPL_UR) continue;
        seen++;
        if (tlp.ido() != expected)
          error($sformatf("%s: %s, expected ido %0d", what, tlp.sprint(), expected));
      end
      if (seen == 0) error($sformatf("%s: no ur completion reached port %0d", what, port));
    endtask

    // UR completions of the block carry IDO only when the request had it and IDO Completion
    // Enable of the port they leave is set
    static task test_ur_ido_enable();
      int requester = 2;
      int target = 4;
      int mark;
      wk_ep_req reqs[$];
      setup(0);

      // answers from the table of the contained port, and reads queued toward it
      ep[target].drop_requests = 1'b1;
      mark = ep[requester].received.size();
      for (int i = 0; i < 4; i++)
        reqs.push_back(ep[requester].mem_read(bar0(target, 'h100 + 32 * i), 32, 1'b0, 1'b1));
      while (ep[target].peer_reads_taken < 4) @(tick);
      cpu.port_write(target, 'h118, 32'h1);
      wait_contained(target, 5'h1F);
      repeat (400) @(tick);
      check_ido(requester, mark, 1'b0, "table answers, IDO Completion Enable clear");

      // answers at the verdict toward the contained destination
      mark = ep[requester].received.size();
      for (int i = 0; i < 4; i++)
        reqs.push_back(ep[requester].mem_read(bar0(target, 'h300 + 32 * i), 32, 1'b0, 1'b1));
      wait_idle(20000);
      check_ido(requester, mark, 1'b0, "verdict answers, IDO Completion Enable clear");

      // the same with IDO Completion Enable set, with and without IDO on the request
      cpu.port_write(requester, 'h088, 32'h0000_0200);
      mark = ep[requester].received.size();
      for (int i = 0; i < 4; i++)
        reqs.push_back(ep[requester].mem_read(bar0(target, 'h400 + 32 * i), 32, 1'b0, 1'b1));
      wait_idle(20000);
      check_ido(requester, mark, 1'b1, "verdict answers with IDO Completion Enable set");
      mark = ep[requester].received.size();
      for (int i = 0; i < 4; i++)
        reqs.push_back(ep[requester].mem_read(bar0(target, 'h500 + 32 * i), 32));
      wait_idle(20000);
      check_ido(requester, mark, 1'b0, "verdict answers to requests without IDO");

      // The ingress rejects reads in the requester's own window. They come last because a
      // credit fault of the ingress's own ur completions would stop the test earlier.
      mark = ep[requester].received.size();
      reqs.push_back(ep[requester].mem_read(bar0(requester, 'h400), 32, 1'b0, 1'b1));
      wait_idle(20000);
      check_ido(requester, mark, 1'b1, "ingress answer with IDO Completion Enable set");
      cpu.port_write(requester, 'h088, 32'h0);
      mark = ep[requester].received.size();
      reqs.push_back(ep[requester].mem_read(bar0(requester, 'h300), 32, 1'b0, 1'b1));
      wait_idle(20000);
      check_ido(requester, mark, 1'b0, "ingress answer, IDO Completion Enable clear");
      foreach (reqs[i])
        if (!reqs[i].done || reqs[i].status != CPL_UR)
          error($sformatf("read %0d: done %0d status %0d, expected ur", i, reqs[i].done,
                          reqs[i].status));
      release_port(target);
    endtask

    // writes to be split that the partner cuts short with its next packet, then replays whole
    static task test_split_cut_short();
      int sizes[3] = '{129, 136, 140};
      logic [31:0] control;
      setup(2);
      cpu.port_read(2, 'h068, control);
      cpu.port_write(2, 'h068, control & 32'hFFFF_FF1F);
      wait_idle(20000);
      ref_model.settle_mps();
      foreach (sizes[i]) begin
        bytes_t data = pattern(sizes[i], 40 + i);
        logic [63:0] addr = bar0(2, 'h1000 + 'h400 * i);
        int mark = ep[2].received.size();
        int replayed = lp[7].tlps_replayed;
        lp[7].cut_tx = 1;
        ep[7].mem_write(addr, data);
        ep[7].mem_write(bar0(3, 'h100 + 'h40 * i), pattern(32, 50 + i));
        wait_idle(20000);
        if (lp[7].cut_tx != 0 || lp[7].tlps_replayed == replayed)
          error($sformatf("the %0d-byte write was not cut and replayed", sizes[i]));
        check_split_write(2, mark, addr, data, '{128, sizes[i] - 128});
        check_credits_back(7, $sformatf("the cut %0d-byte write", sizes[i]));
      end
    endtask

    // ERR_FATAL in the encoding of cocotbext-pcie
    static task test_err_fatal_32h();
      logic [31:0] value;
      setup(0);
      cpu.port_write(3, 'h114, 32'h0);
      ep[3].send_message(8'h32, MSG_ROUTE_RC, 16'h0);
      repeat (400) @(tick);
      cpu.port_read(3, 'h108, value);
      if (value != 32'h0020_0000)
        error($sformatf("port 3 ERR_STATUS %h after message 32h, expected 00200000", value));
      cpu.port_read(3, 'h120, value);
      if (value[8]) error($sformatf("port 3 HDR_LOG_STATUS %h logs a header for ERR_FATAL", value));
      cpu.port_read(3, 'h11C, value);
      if (value[0]) error("port 3 contained with CONTAIN_ENABLE 0");

      ep[6].send_message(8'h32, MSG_ROUTE_RC, 16'h0);
      wait_contained(6, 5'(ERR_MSG_FATAL));
      cpu.port_read(6, 'h108, value);
      if (value != 32'h0020_0000)
        error($sformatf("port 6 ERR_STATUS %h after message 32h, expected 00200000", value));
      release_port(6);
      cpu_round_trip(6, 'h200, 32, 6);
    endtask
  endclass

endpackage
