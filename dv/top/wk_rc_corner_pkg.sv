package wk_rc_corner_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_scrub_mon_pkg::*;

  // entries of each root port's forwarded-request table
  localparam int PEER_TABLE_ENTRIES = 32;

  // host path, timeout, forwarded-request table, upset and reset tests
  class wk_rc_corner extends wk_rc_util;
    static function logic [63:0] port_ecam(int port, int offset);
      return ECAM_BASE + {36'h0, 8'h00, 5'(port + 1), 3'd0, 12'(offset)};
    endfunction

    // a one-dword configuration write that the test does not wait for
    static function wk_axi_txn start_cfg_write(logic [63:0] addr, logic [31:0] value, int id);
      logic [127:0] data[$];
      logic [ 15:0] strb[$];
      data.push_back({4{value}});
      strb.push_back(16'h000F << (addr[3:2] * 4));
      return cpu.start_write({addr[63:2], 2'b00}, 0, 2, 2'd1, id, data, strb);
    endfunction

    static function wk_axi_txn start_trigger(int port);
      return start_cfg_write(port_ecam(port, 'h118), 32'h1, 0);
    endfunction

    // the port that owns a ram, from the first index in its instance path, and the host port for
    // the host bridge's own rams
    static function int site_port(string path);
      int value = -1;
      for (int c = 0; c < path.len(); c++) begin
        if (path[c] == "[" && value < 0) value = 0;
        else if (value >= 0 && path[c] >= "0" && path[c] <= "9")
          value = 10 * value + (path[c] - "0");
        else if (value >= 0) return value;
      end
      return value < 0 ? HOST_PORT : value;
    endfunction

    static task wait_until(longint unsigned when);
      while (cycle < when) @(tick);
    endtask

    static function int count_received(int port, kind_e kind, int from);
      int count = 0;
      for (int i = from; i < ep[port].received.size(); i++)
      if (ep[port].received[i].kind() == kind) count++;
      return count;
    endfunction

    // a cpu read stalled on R in the middle of its data holds back no dma write or msi
    static task test_host_r_stall();
      wk_axi_txn reads[$];
      int writes;
      longint unsigned start;
      setup(2);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        reads.push_back(cpu.start_read(bar2(p, 'h3000), 255, 4, 2'd1, 8 + p));
      start = cycle;
      while (reads[0].data.size() < 2) begin
        if (cycle - start > 40000) begin
          error("the first read returned no data");
          break;
        end
        @(tick);
      end
      cpu.r_ready_pct = 0;
      repeat (500) @(tick);

      writes = mem.writes_done;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        for (int i = 0; i < 8; i++)
        ep[p].mem_write(host_addr(p, 'h9000 + 'h200 * i), pattern(256, 3 * p + i));
        ep[p].mem_write(host_addr(8, 'h40 + 4 * p), pattern(4, 50 + p));
      end
      start = cycle;
      while (mem.writes_done - writes < 9 * NUM_ROOT_PORTS && cycle - start < 8000) @(tick);
      if (mem.writes_done - writes != 9 * NUM_ROOT_PORTS)
        error($sformatf(
              "%0d of %0d dma writes and msis completed while R was stalled",
              mem.writes_done - writes,
              9 * NUM_ROOT_PORTS
              ));
      if (reads[0].done) error("the stalled read completed while rready was low");
      cpu.r_ready_pct = 100;
      foreach (reads[i]) cpu.wait_txn(reads[i]);
    endtask

    // a configuration write held in the host input by a partner without non-posted credits
    // times out there and is never carried out
    static task hold_np_credit(int port);
      bytes_t back;
      logic [1:0] resp;
      lp[port].hold_updates[1] = 1'b1;
      cpu.read_bytes(bar0(port, 'h100), 4, 1, back, resp);
      if (resp != 2'b00) error($sformatf("read that takes the last credit gave resp %0d", resp));
    endtask

    static task test_timeout_cfg_credits();
      int port = 4;
      int mark;
      logic [31:0] discards;
      logic [31:0] timeouts;
      logic [31:0] value;
      logic [31:0] original;
      logic [1:0] resp;
      lp[port].adv_hdr[1]  = 1;
      lp[port].adv_data[1] = 1;
      setup(0);
      free_errors[port] |= NUM_ERR'(1) << ERR_CPL_TIMEOUT;
      cpu.reg_write('h010, 32'd0);
      cpu.reg_write('h014, 32'd300);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 16;
      ref_model.strict_discard = 1'b1;
      cpu.reg_read('h090, discards);
      cpu.reg_read('h094, timeouts);
      original = ep[port].cfg[18];

      hold_np_credit(port);
      mark = ep[port].received.size();
      cpu.cfg_write(cpu.sec_bus[port], 5'd0, 3'd0, 'h048, 4, original ^ 32'h0000_0800, resp);
      if (resp != 2'b10)
        error($sformatf("configuration write held for credits gave resp %0d", resp));
      lp[port].hold_updates[1] = 1'b0;
      wait_idle(20000);
      read_host_discards(int'(discards) + 1, 2000, value);
      if (count_received(port, KIND_CFG_WR, mark) != 0 || ep[port].cfg[18] != original)
        error("the timed-out configuration write reached the endpoint");
      if (value != discards + 1)
        error($sformatf("HOST_DISCARDS went from %0d to %0d", discards, value));
      cpu.reg_read('h094, value);
      if (value != timeouts + 1)
        error($sformatf("HOST_TIMEOUTS went from %0d to %0d", timeouts, value));
    endtask

    // the credit for a held configuration write comes back around its expiry, so that in one of
    // the trials it departs in its expiry cycle: it is carried out or counted, never both
    static task test_timeout_departure();
      int port = 4;
      int limit = 300;
      int outcomes[2] = '{0, 0};
      lp[port].adv_hdr[1]  = 1;
      lp[port].adv_data[1] = 1;
      setup(0);
      free_errors[port] |= NUM_ERR'(1) << ERR_CPL_TIMEOUT;
      cpu.reg_write('h010, 32'd0);
      cpu.reg_write('h014, 32'(limit));
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 16;
      ref_model.strict_discard = 1'b1;
      for (int trial = 0; trial < 24; trial++) begin
        int offset = limit - 60 + 5 * trial;
        int mark;
        bit carried;
        logic [31:0] discards;
        logic [31:0] value;
        wk_axi_txn write;
        cpu.reg_read('h090, discards);
        hold_np_credit(port);
        mark = ep[port].received.size();
        write = start_cfg_write(cpu.ecam(cpu.sec_bus[port], 5'd0, 3'd0, 'h048),
                                ep[port].cfg[18] ^ 32'h0000_0001, 3);
        while (!write.addr_done) @(tick);
        wait_until(write.t_addr + longint'(offset));
        lp[port].hold_updates[1] = 1'b0;
        cpu.wait_txn(write);
        wait_idle(20000);

        // the write is carried out or counted once its cell crosses, which waits for the credit
        begin
          longint unsigned start = cycle;
          forever begin
            carried = count_received(port, KIND_CFG_WR, mark) != 0;
            cpu.reg_read('h090, value);
            if (carried || value != discards || cycle - start > 2000) break;
            repeat (16) @(tick);
          end
        end
        if (write.resp[0] == 2'b00 && !carried)
          error($sformatf("trial %0d: OKAY for a write the endpoint never saw", trial));
        if (carried && value != discards)
          error($sformatf("trial %0d: write carried out and counted in HOST_DISCARDS", trial));
        if (!carried && value != discards + 1)
          error($sformatf(
                "trial %0d: write neither carried out nor counted once (HOST_DISCARDS %0d to %0d)",
                trial,
                discards,
                value
                ));
        outcomes[carried]++;
      end
      $display("departure sweep: %0d writes discarded, %0d carried out", outcomes[0], outcomes[1]);
      if (outcomes[0] == 0 || outcomes[1] == 0)
        error("the sweep did not straddle the expiry of the held write");
    endtask

    // completions that reach the block around the expiry of their request: exactly one
    // response each, the completion winning a tie
    static task test_timeout_race();
      int port = 5;
      int limit = 400;
      int outcomes[2] = '{0, 0};
      setup(0);
      free_errors[port] |= NUM_ERR'(1) << ERR_CPL_TIMEOUT | NUM_ERR'(1) << ERR_UNEXPECTED_CPL;
      cpu.reg_write('h010, 32'd3);
      cpu.reg_write('h014, 32'(limit / 4));
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 16;
      for (int trial = 0; trial < 32; trial++) begin
        wk_axi_txn read;
        ep[port].late_cpl = limit - 160 + 6 * trial;
        read = cpu.start_read(bar0(port, 'h400 + 16 * trial), 0, 4, 2'd1, 12);
        cpu.wait_txn(read);
        outcomes[read.resp[0]==2'b00]++;
        wait_idle(20000);
      end
      ep[port].late_cpl = 0;
      $display("race sweep: %0d timeouts, %0d completions", outcomes[0], outcomes[1]);
      if (outcomes[0] == 0 || outcomes[1] == 0) error("the sweep did not straddle the timeout");
      cpu_round_trip(port, 'h900, 16, 4);
    endtask

    // sixty-four 4096-byte reads with different ids, then one id that fills the read buffer
    static task test_cpu_read_ids();
      wk_axi_txn txns[$];
      longint unsigned last_handshake = 0;
      int overlap = 0;
      int most = 0;
      int reads_seen[NUM_ROOT_PORTS];
      int cpls_seen[NUM_ROOT_PORTS];
      longint unsigned request_at[NUM_ROOT_PORTS][$];
      longint unsigned answer_at[NUM_ROOT_PORTS][$];
      setup(2);
      for (int i = 0; i < NUM_TAGS; i++)
        txns.push_back(cpu.start_read(bar2(i % 8, 'h1000 * (i / 8)), 255, 4, 2'd1, i));
      foreach (txns[i]) cpu.wait_txn(txns[i]);
      foreach (txns[i]) if (txns[i].t_addr > last_handshake) last_handshake = txns[i].t_addr;
      foreach (txns[i]) if (txns[i].t_resp >= last_handshake) overlap++;
      if (overlap != NUM_TAGS)
        error($sformatf("%0d of %0d reads outstanding at the last AR handshake", overlap, NUM_TAGS
              ));

      // same id: an accepted read behind an older one reserves 4096 bytes of the 16 KB buffer
      txns.delete();
      foreach (reads_seen[p]) begin
        reads_seen[p] = ep[p].reads_answered;
        cpls_seen[p]  = lp[p].final_cpls_sent;
      end
      for (int i = 0; i < 10; i++)
        txns.push_back(cpu.start_read(bar2(i % 8, 'h8000 + 'h1000 * (i / 8)), 255, 4, 2'd1, 5));

      // link side of each read, for the log
      while (!txns[txns.size()-1].done) begin
        foreach (reads_seen[p]) begin
          if (ep[p].reads_answered != reads_seen[p]) begin
            reads_seen[p] = ep[p].reads_answered;
            request_at[p].push_back(cycle);
          end
          if (lp[p].final_cpls_sent != cpls_seen[p]) begin
            cpls_seen[p] = lp[p].final_cpls_sent;
            answer_at[p].push_back(cycle);
          end
        end
        @(tick);
      end
      foreach (txns[i]) cpu.wait_txn(txns[i]);
      foreach (txns[i]) begin
        int p = i % 8;
        int n = i / 8;
        $display(
            "same-id read %0d: issued %0d, ar %0d, mrd at port %0d %0d, last cpl %0d, r %0d to %0d",
            i, txns[i].t_issue, txns[i].t_addr, p, n < request_at[p].size() ? request_at[p][n] : 0,
            n < answer_at[p].size() ? answer_at[p][n] : 0, txns[i].beat_cycle[0], txns[i].t_resp);
      end
      foreach (txns[i]) begin
        int outstanding = 0;
        for (int k = 0; k <= i; k++) if (txns[k].t_resp >= txns[i].t_addr) outstanding++;
        if (outstanding > most) most = outstanding;
        if (i > 0 && txns[i].t_resp < txns[i-1].t_resp)
          error("reads of one id returned out of order");
      end
      $display("same-id reads: at most %0d outstanding", most);
      if (most > 1 + 16384 / 4096)
        error($sformatf("%0d reads of one id outstanding, over the read buffer's room", most));
    endtask

    // output 8's quotas filled by partial tlps from every input, without a deadlock
    static task test_host_quota();
      wk_axi_txn reads[$];
      mem.w_ready_pct = 8;
      setup(2);
      set_port_msi(7, host_addr(8, 'h100), 16'h77);
      cpu.r_ready_pct = 30;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        for (int i = 0; i < 6; i++)
        ep[p].mem_write(host_addr(p, 'hA000 + 'h200 * i), pattern(512, 9 * p + i));
        for (int i = 0; i < 2; i++) void'(ep[p].mem_read(host_addr(p, 'hB000 + 'h200 * i), 512));
        reads.push_back(cpu.start_read(bar2(p, 'h5000), 255, 4, 2'd1, 30 + p));
      end
      repeat (600) @(tick);
      ref_model.expect_block_msi(7);
      cpu.port_write(7, 'h118, 32'h1);
      wait_contained(7, 5'h1F, 40000);
      foreach (reads[i]) cpu.wait_txn(reads[i]);
      wait_idle(300000);
      mem.w_ready_pct = 100;
      cpu.r_ready_pct = 100;
      release_port(7);
      cpu_round_trip(7, 'h100, 32, 7);
    endtask

    // forwarded-request table: a peer read already sent on the port's link gets one ur
    static task check_single_answer(wk_ep_req req, string what, bit ur_only = 1'b1);
      if (req == null) return;
      if (!req.done || req.completions != 1 || (ur_only && req.status != CPL_UR))
        error($sformatf(
              "%s: done %0d status %0d completions %0d", what, req.done, req.status, req.completions
              ));
    endtask

    static task test_contain_peer_sent();
      int port = 1;
      wk_ep_req reqs[$];
      setup(0);
      ep[port].drop_requests = 1'b1;
      for (int i = 0; i < 4; i++) begin
        reqs.push_back(ep[0].mem_read(bar0(port, 'h100 + 8 * i), 8));
        reqs.push_back(ep[2].mem_read(bar2(port, 'h200 + 64 * i), 64));
      end
      while (ep[port].peer_reads_taken < 8) @(tick);
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      wait_idle(50000);
      foreach (reqs[i]) check_single_answer(reqs[i], $sformatf("peer read %0d", i));
      ep[port].drop_requests = 1'b0;
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 9);
    endtask

    // a peer read released at output 1 and not yet sent: the partner takes no packet, so the
    // first write waits at the head of the link and the read waits behind it in the output
    static task test_contain_peer_released();
      int port = 1;
      int received;
      wk_ep_req req;
      setup(2);
      ep[port].drop_requests = 1'b1;
      lp[port].hold_tx = 1'b1;
      received = lp[port].tlps_received;
      for (int i = 0; i < 3; i++) ep[2].mem_write(bar0(port, 'h1000 + 'h200 * i), pattern(512, i));
      repeat (40) @(tick);
      req = ep[0].mem_read(bar0(port, 'h80), 16);
      repeat (400) @(tick);
      if (lp[port].tlps_received != received || ep[port].peer_reads_taken != 0)
        error("a tlp left on the held link before containment");
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      ref_model.head_in_link(2, port);
      lp[port].hold_tx = 1'b0;
      wait_idle(50000);
      check_single_answer(req, "peer read released at output 1");
      check_discards(port);
      ep[port].drop_requests = 1'b0;
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 9);
    endtask

    // containment lands at a sweep of moments while a peer read and a long write cross over
    static task test_contain_peer_half();
      int port = 1;
      setup(2);
      ep[port].drop_requests = 1'b1;
      for (int trial = 0; trial < 8; trial++) begin
        wk_ep_req req;
        wk_axi_txn trigger;
        int sent = lp[0].tlps_sent;
        ep[2].mem_write(bar0(port, 'h2000), pattern(512, trial));
        req = ep[0].mem_read(bar0(port, 'h40 + 8 * trial), 8);
        while (lp[0].tlps_sent == sent) @(tick);
        repeat (6 * trial) @(tick);
        trigger = start_trigger(port);
        cpu.wait_txn(trigger);
        wait_contained(port, 5'h1F);
        wait_idle(50000);
        check_single_answer(req, $sformatf("trial %0d peer read", trial));
        check_discards(port);
        release_port(port);
      end
      ep[port].drop_requests = 1'b0;
      cpu_round_trip(port, 'h200, 16, 9);
    endtask

    // a completion in input 1, held by the requester's missing completion credits, when port 1
    // is contained: its request is still answered once
    static task test_contain_cpl_held();
      int port = 1;
      int answered;
      wk_ep_req held;
      wk_ep_req reqs[$];
      lp[0].adv_hdr[2]  = 2;
      lp[0].adv_data[2] = 8;
      setup(0);
      lp[0].hold_updates[2] = 1'b1;
      answered = lp[port].final_cpls_sent;
      for (int i = 0; i < 2; i++) reqs.push_back(ep[0].mem_read(bar0(port, 'h300 + 16 * i), 16));
      begin
        longint unsigned start = cycle;
        while (!(reqs[0].done && reqs[1].done) && cycle - start < 600) @(tick);
      end
      held = ep[0].mem_read(bar0(port, 'h380), 16);
      repeat (600) @(tick);
      foreach (reqs[i])
        if (!reqs[i].done) error($sformatf("read %0d had credits and no answer", i));
      if (held.done) error("the held completion was delivered without credits");
      if (lp[port].final_cpls_sent - answered != 3)
        error($sformatf("port %0d's device sent %0d of 3 completions before the containment", port,
                        lp[port].final_cpls_sent - answered));
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      lp[0].hold_updates[2] = 1'b0;
      wait_idle(50000);
      check_single_answer(held, "read whose completion was held in input 1", 1'b0);
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 9);
    endtask

    // a slow device fills the forwarded-request table: never more reads on the link than the
    // table holds, and posted writes behind the waiting reads still get through
    static task test_peer_table_full();
      int port = 1;
      int sources[] = '{0, 2, 3, 4};
      int reads = 2 * PEER_TABLE_ENTRIES / 4;
      int most = 0;
      int writes;
      int taken_before;
      int answered_before;
      longint unsigned start;
      wk_ep_req reqs[$];
      setup(0);
      ep[port].cpl_delay = 6000;

      // enumeration has already sent completions from port 1's partner
      taken_before = ep[port].peer_reads_taken;
      answered_before = lp[port].final_cpls_sent;
      foreach (sources[s])
        for (int i = 0; i < reads; i++)
          reqs.push_back(ep[sources[s]].mem_read(bar0(port, 'h400 * s + 4 * i), 4));
      repeat (800) @(tick);
      writes = ep[port].writes_received;
      foreach (sources[s])
        for (int i = 0; i < 4; i++)
          ep[sources[s]].mem_write(bar2(port, 'h1000 * s + 64 * i), pattern(64, 4 * s + i));
      start = cycle;
      while (cycle - start < 4000) begin
        int outstanding = (ep[port].peer_reads_taken - taken_before) -
            (lp[port].final_cpls_sent - answered_before);
        if (outstanding > most) most = outstanding;
        @(tick);
      end
      if (ep[port].writes_received - writes != 16)
        error($sformatf(
              "%0d of 16 posted writes passed the reads waiting for the table",
              ep[port].writes_received - writes
              ));
      if (most > PEER_TABLE_ENTRIES)
        error($sformatf(
              "%0d peer reads outstanding on the link, the table has %0d", most, PEER_TABLE_ENTRIES
              ));
      if (most < PEER_TABLE_ENTRIES)
        error($sformatf("only %0d peer reads reached the link, the table never filled", most));
      ep[port].cpl_delay = 0;
      wait_idle(200000);
      foreach (reqs[i]) check_single_answer(reqs[i], $sformatf("table read %0d", i), 1'b0);
    endtask

    // a device that never answers peer reads: its table entries age out after PEER_AGE_LIMIT
    // ticks, are counted and logged, and the peer reads waiting for entries then go through
    static task test_peer_age();
      int port = 1;
      int sources[] = '{0, 2, 3, 4};
      int prescale = 3;
      int limit = 1000;
      longint unsigned tick_cycles = 64'(prescale + 1);
      longint unsigned first_made = 0;
      longint unsigned last_made;
      longint unsigned earliest;
      longint unsigned latest;
      logic [31:0] aged;
      logic [31:0] value;
      bit logged = 1'b0;
      wk_ep_req dropped[$];
      wk_ep_req later[$];
      setup(0);
      cpu.reg_write('h010, 32'(prescale));
      cpu.reg_write('h0A0, 32'(limit));
      cpu.reg_read('h0A4, aged);
      ep[port].drop_requests = 1'b1;

      // fill the table with reads the device drops
      foreach (sources[s])
        for (int i = 0; i < PEER_TABLE_ENTRIES / 4; i++)
          dropped.push_back(ep[sources[s]].mem_read(bar0(port, 'h400 * s + 4 * i), 4));
      last_made = cycle;
      while (ep[port].peer_reads_taken < PEER_TABLE_ENTRIES) begin
        if (cycle - last_made > 20000) begin
          error($sformatf("only %0d peer reads reached port %0d", ep[port].peer_reads_taken, port));
          return;
        end
        @(tick);
      end
      last_made = cycle;
      foreach (dropped[i])
        if (first_made == 0 || dropped[i].tlp.rx_done < first_made)
          first_made = dropped[i].tlp.rx_done;

      // reads behind them wait for entries, and the requesters of the dropped reads give up
      foreach (sources[s])
        for (int i = 0; i < 2; i++)
          later.push_back(ep[sources[s]].mem_read(bar0(port, 'h2000 + 'h100 * s + 8 * i), 8));
      ep[port].drop_requests = 1'b0;
      foreach (dropped[i]) ep[sources[i/(PEER_TABLE_ENTRIES/4)]].give_up(dropped[i]);

      // an entry ages at a tick boundary, from one tick before its limit after it was made, and
      // is freed within 32 cycles of reaching it
      earliest = first_made + 64'(limit - 1) * tick_cycles;
      latest = last_made + 64'(limit + 1) * tick_cycles + 32;
      wait_until(earliest - 300);
      cpu.reg_read('h0A4, value);
      if (cycle <= earliest && value != aged)
        error($sformatf("PEER_AGED went from %0d to %0d before the age limit", aged, value));
      if (ep[port].peer_reads_taken != PEER_TABLE_ENTRIES)
        error($sformatf(
              "%0d peer reads reached port %0d with its table full",
              ep[port].peer_reads_taken,
              port
              ));
      wait_until(latest);
      cpu.reg_read('h0A4, value);
      if (value != aged + PEER_TABLE_ENTRIES)
        error($sformatf(
              "PEER_AGED went from %0d to %0d, expected %0d entries aged",
              aged,
              value,
              PEER_TABLE_ENTRIES
              ));

      // the log holds one of the aged entries of port 1, and its valid bit clears
      cpu.reg_read('h0A8, value);
      foreach (dropped[i])
        if (value[23:8] == dropped[i].tlp.req_id() && value[7:0] == dropped[i].tlp.tag())
          logged = 1'b1;
      if (!value[31] || value[26:24] != 3'(port) || !logged)
        error($sformatf("PEER_AGED_LAST %h does not hold an aged entry of port %0d", value, port));
      cpu.reg_write('h0A8, 32'h8000_0000);
      cpu.reg_read('h0A8, value);
      if (value[31]) error($sformatf("PEER_AGED_LAST %h still valid after clearing", value));
      foreach (dropped[i]) ref_model.entry_aged(port, dropped[i].tlp.req_id(), dropped[i].tlp.tag());

      wait_idle(50000);
      foreach (later[i]) begin
        check_single_answer(later[i], $sformatf("peer read %0d after the ageing", i), 1'b0);
        if (later[i].status != CPL_SC)
          error($sformatf("peer read %0d after the ageing ended with status %0d", i,
                          later[i].status));
        else begin
          bytes_t want;
          bytes_t seen = later[i].data;
          for (int b = 0; b < 8; b++) want.push_back(ep[port].peek(later[i].addr + 64'(b)));
          if (bytes_diff(seen, want) != "")
            error($sformatf("peer read %0d after the ageing: %s", i, bytes_diff(seen, want)));
        end
      end
      if (ep[port].peer_reads_taken != PEER_TABLE_ENTRIES + later.size())
        error($sformatf("port %0d took %0d peer reads, expected %0d", port,
                        ep[port].peer_reads_taken, PEER_TABLE_ENTRIES + later.size()));
    endtask

    // containment at a sweep of moments around the completion of a peer read: the completion is
    // delivered or the request answered with ur, never both
    static task test_contain_cpl_race();
      int port = 1;
      int outcomes [2] = '{0, 0};
      setup(0);
      ep[port].cpl_delay = 200;
      for (int trial = 0; trial < 12; trial++) begin
        wk_ep_req req;
        wk_axi_txn trigger;
        int sent = lp[0].tlps_sent;
        req = ep[0].mem_read(bar0(port, 'h600 + 8 * trial), 8);
        while (lp[0].tlps_sent == sent) @(tick);
        repeat (200 + 12 * trial) @(tick);
        trigger = start_trigger(port);
        cpu.wait_txn(trigger);
        wait_contained(port, 5'h1F);
        wait_idle(50000);
        check_single_answer(req, $sformatf("trial %0d peer read", trial), 1'b0);
        if (req.done) outcomes[req.status==CPL_SC]++;
        release_port(port);
      end
      ep[port].cpl_delay = 0;
      $display("completion race: %0d answered with ur, %0d completed", outcomes[0], outcomes[1]);
      if (outcomes[0] == 0 || outcomes[1] == 0) error("the sweep did not straddle the completion");
    endtask

    // containment at a sweep of moments while 512-byte writes cross the switch both ways
    static task test_contain_half_xbar();
      int port = 5;
      setup(2);
      for (int trial = 0; trial < 8; trial++) begin
        wk_axi_txn trigger;
        for (int i = 0; i < 6; i++) begin
          ep[2].mem_write(bar0(port, 'h1000 + 'h200 * i), pattern(512, trial * 8 + i));
          ep[port].mem_write(bar0(2, 'h1000 + 'h200 * i), pattern(512, trial * 8 + i + 64));
        end
        repeat (100 + 13 * trial) @(tick);
        $display("trial %0d: containment triggered at cycle %0d", trial, cycle);
        trigger = start_trigger(port);
        cpu.wait_txn(trigger);
        wait_contained(port, 5'h1F);
        wait_idle(50000);
        check_discards(port);

        // every trial writes the same addresses, so a write that may have been dropped and was
        // not delivered must not be matched by a later trial's write
        ref_model.settle_dropped();
        release_port(port);
      end
      start_traffic(3, 2);
    endtask

    // the block's sequence numbers and the partner's wrap while replays run on both sides
    static task test_seq_wrap_replay();
      int count = 4600;
      setup(0);
      lp[1].ack_delay = 120;
      for (int i = 0; i < count; i++)
        ep[0].mem_write(bar0(1, 'h8000 + 4 * (i % 2048)), pattern(4, i));
      while (lp[1].tlps_received < 4090) @(tick);
      lp[1].corrupt_rx = 1;
      while (lp[0].tlps_sent < 4093) @(tick);
      lp[0].corrupt_tx = 1;
      ref_model.raise(0, ERR_BAD_TLP);
      wait_idle(200000);
      if (lp[1].naks_sent == 0) error("port 1's partner sent no nak");
      if (lp[0].naks_received == 0) error("the block did not nak the corrupted tlp");
      if (lp[0].tlps_replayed == 0) error("port 0's partner replayed nothing");
      if (lp[1].tlps_received < count) error("the writes did not all reach port 1");
    endtask

    // scrub requests come once per interval of this many cycles
    localparam int SCRUB_INTERVAL = 1024;
    localparam int SCRUB_TARGET = 1 << 20;

    static function bit path_has(string path, string word);
      for (int c = 0; c + word.len() <= path.len(); c++)
      if (path.substr(c, c + word.len() - 1) == word) return 1'b1;
      return 1'b0;
    endfunction

    // the kind of a secded ram (wk_mem_e) from its instance path, or -1
    static function int mem_kind(string path);
      if (path_has(path, "rdbuf")) return int'(MEM_RDBUF);
      // the host bridge's other ram is the dma read-data buffer
      if (path_has(path, "u_host.")) return int'(MEM_DMABUF);
      if (path_has(path, "replay")) return int'(MEM_REPLAY);
      if (path_has(path, "reasm")) begin
        if (path_has(path, "bank0") || path_has(path, "bank[0]")) return int'(MEM_POOL_BANK0);
        if (path_has(path, "bank1") || path_has(path, "bank[1]")) return int'(MEM_POOL_BANK1);
        return -1;
      end
      if (path_has(path, "voq")) begin
        if (path_has(path, "free")) return int'(MEM_VOQ_FREE);
        if (path_has(path, "link")) return int'(MEM_VOQ_LINK);
        if (path_has(path, "desc")) return int'(MEM_VOQ_DESC);
        if (path_has(path, "bank0") || path_has(path, "bank[0]")) return int'(MEM_VOQ_BANK0);
        if (path_has(path, "bank1") || path_has(path, "bank[1]")) return int'(MEM_VOQ_BANK1);
      end
      return -1;
    endfunction

    static function string kind_name(int kind);
      wk_mem_e value = wk_mem_e'(kind);
      return value.name();
    endfunction

    // every secded ram of the block as an upset site, with its scrub port
    static function void block_rams(ref int sites[$]);
      string words[$];
      words.push_back("dut");
      find_sites(SITE_RAM, words, sites);
      foreach (sites[i])
      if (scrub_mem_of(upset_site_path[sites[i]]) < 0 || mem_kind(upset_site_path[sites[i]]) < 0)
        error($sformatf("ram %s has no scrub port or known kind", upset_site_path[sites[i]]));
    endfunction

    static function int ram_of(int kind, int port);
      int sites[$];
      string words[$];
      words.push_back("dut");
      find_sites(SITE_RAM, words, sites);
      foreach (sites[i])
      if (mem_kind(upset_site_path[sites[i]]) == kind && site_port(upset_site_path[sites[i]]) == port)
        return sites[i];
      return -1;
    endfunction

    // after a scrub answer the ram's pointed word waits a whole interval
    static task wait_scrub_ack(int ram);
      longint unsigned acks = scrub_acks[ram];
      longint unsigned start = cycle;
      while (scrub_acks[ram] == acks && cycle - start < 4 * SCRUB_INTERVAL) @(tick);
      if (scrub_acks[ram] == acks)
        error($sformatf("%s: no scrub answer in %0d cycles", scrub_mem_path[ram], cycle - start));
    endtask

    static task wait_scrub_visit(int ram, int word, longint unsigned after, int limit,
                                 output bit seen);
      longint unsigned start = cycle;
      while (scrub_word_last[scrub_mem_base[ram]+word] <= after && cycle - start < limit) @(tick);
      seen = scrub_word_last[scrub_mem_base[ram]+word] > after;
    endtask

    // a second bit in the same 72-bit lane
    static function int partner_bit(int bit_index, int width);
      if ((bit_index + 1) % 72 == 0 || bit_index + 1 >= width) return bit_index - 1;
      return bit_index + 1;
    endfunction

    static function logic [31:0] ecc_last_value(int kind, int port, int word, bit uncorrectable,
                                                bit by_scrub);
      return 32'h8000_0000 | (by_scrub ? 32'h0020_0000 : 32'h0) |
          (uncorrectable ? 32'h0010_0000 : 32'h0) | (32'(port) << 16) | (32'(kind) << 12) |
          32'(word);
    endfunction

    // One upset in the word the ram's scrubber takes next: a single-bit one is counted,
    // logged and written back, a double-bit one counted, logged and left in place. The test
    // puts a double-bit word back afterwards, so that the next pass finds nothing.
    static task scrub_upset(int site, int index, bit double_bit);
      string path = upset_site_path[site];
      int ram = scrub_mem_of(path);
      int width = upset_site_width[site];
      int kind = mem_kind(path);
      int port = site_port(path);
      int bit_index = (index * 11 + 3) % width;
      int second = partner_bit(bit_index, width);
      int word;
      logic stored;
      logic restored;
      logic [31:0] count_before;
      logic [31:0] after;
      logic [31:0] last;
      logic [31:0] status;
      logic [31:0] expected;
      longint unsigned hit;
      bit seen;
      if (ram < 0 || kind < 0) return;

      cpu.reg_read(double_bit ? 'h02C : 'h028, count_before);
      cpu.reg_write('h030, 32'h8000_0000);
      cpu.reg_write('h080, 32'hFFFF_FFFF);
      if (port < NUM_ROOT_PORTS) cpu.port_write(port, 'h108, 32'(1) << ERR_CORR_INTERNAL);

      wait_scrub_ack(ram);
      word = scrub_pointer[ram];
      peek_site(site, word, bit_index, stored);
      upset(site, word, bit_index);
      if (double_bit) upset(site, word, second);
      hit = cycle;
      wait_scrub_visit(ram, word, hit, 4 * SCRUB_INTERVAL, seen);
      if (!seen) begin
        error($sformatf("%s word %0d: not scrubbed within %0d cycles", path, word, cycle - hit));
        return;
      end
      repeat (8) @(tick);

      if (!double_bit) begin
        peek_site(site, word, bit_index, restored);
        if (restored !== stored)
          error($sformatf("%s word %0d: bit %0d not written back by the scrubber", path, word,
                          bit_index));
      end else if (write_word_last[scrub_mem_base[ram]+word] < hit) begin
        upset(site, word, bit_index);
        upset(site, word, second);
      end

      cpu.reg_read(double_bit ? 'h02C : 'h028, after);
      if (after - count_before != 1)
        error($sformatf("%s word %0d: %s went from %0d to %0d", path, word,
                        double_bit ? "ECC_UNCORRECTABLE" : "ECC_CORRECTED", count_before, after));
      cpu.reg_read('h030, last);
      expected = ecc_last_value(kind, port, word, double_bit, 1'b1);
      if ((last & 32'h803F_F1FF) != expected)
        error($sformatf("%s word %0d: ECC_LAST %h, expected %h", path, word, last, expected));
      cpu.reg_read('h080, status);
      if (double_bit && !status[17])
        error($sformatf("%s: INT_STATUS %h without SCRUB_UNCORRECTABLE", path, status));
      if (double_bit && port == HOST_PORT && !status[16])
        error($sformatf("%s: INT_STATUS %h without HOST_ERROR", path, status));
      if (port < NUM_ROOT_PORTS && !double_bit) begin
        ref_model.raise(port, ERR_CORR_INTERNAL);
        cpu.port_read(port, 'h108, status);
        if (!status[ERR_CORR_INTERNAL])
          error($sformatf("%s: port %0d ERR_STATUS %h without ERR_CORR_INTERNAL", path, port,
                          status));
      end
    endtask

    // words written since a cycle and not read since their write, which tlps still occupy
    static function void held_words(int ram, longint unsigned since, ref int words[$]);
      words.delete();
      for (int w = 0; w < scrub_mem_words[ram]; w++) begin
        int index = scrub_mem_base[ram] + w;
        if (write_word_last[index] > since && read_word_last[index] < write_word_last[index])
          words.push_back(w);
      end
    endfunction

    // cycle at which each word of the last upset_words call was upset
    static longint unsigned upset_time[int];

    // every held word of a ram upset in one bit, or two of one lane
    static task upset_words(int site, int words[$], bit double_bit);
      int width = upset_site_width[site];
      upset_time.delete();
      foreach (words[i]) begin
        int bit_index = (words[i] * 7 + i) % width;
        upset(site, words[i], bit_index);
        if (double_bit) upset(site, words[i], partner_bit(bit_index, width));
        upset_time[words[i]] = cycle;
      end
    endtask

    // words that kept a double-bit upset because nothing wrote them again are put back
    static task restore_words(int site, int words[$], longint unsigned hit);
      int ram = scrub_mem_of(upset_site_path[site]);
      int width = upset_site_width[site];
      foreach (words[i]) begin
        int bit_index = (words[i] * 7 + i) % width;
        if (write_word_last[scrub_mem_base[ram]+words[i]] > hit) continue;
        upset(site, words[i], bit_index);
        upset(site, words[i], partner_bit(bit_index, width));
      end
    endtask

    // Writes from src toward dst, held while the partner of dst takes no packet: the pool of
    // output dst fills and the rest waits in input src. Returns the cycle the writes started.
    static task hold_writes(int src, int dst, int count, int seed, output longint unsigned mark);
      int received = lp[dst].tlps_received;
      lp[dst].hold_tx = 1'b1;
      mark = cycle;
      for (int i = 0; i < count; i++)
      ep[src].mem_write(bar0(dst, 'h2000 + 'h100 * (i % 48)), pattern(256, seed * 64 + i));
      for (int waited = 0; waited < 4000 && ep[src].issue_q.size() != 0; waited++) @(tick);
      repeat (1500) @(tick);
      if (lp[dst].tlps_received != received)
        error($sformatf("port %0d took packets while held", dst));
    endtask

    // Once the flush of a containment is over and nothing else is in flight, the tlps the model
    // still holds as possibly dropped were dropped, and a late delivery of one is an error.
    static task wait_flushed(int limit, string what);
      longint unsigned start = cycle;
      wait_idle(limit, 1'b0);
      if (cycle - start > longint'(limit)) begin
        error($sformatf("%s: traffic did not settle within %0d cycles (%0d pending)", what, limit,
                        ref_model.pending_count()));
        dump_state();
      end
      ref_model.settle_dropped();
    endtask

    // The discard counters of a port after a double-bit error: the tlps discarded for it are
    // counted in DISCARD_UNCORRECTABLE or DISCARD_REPLAY instead of their class. A descriptor is
    // read ahead into the head registers, so its error can contain the port before any cell of
    // the flagged unit crosses, and then nothing is discarded at reassembly.
    static task check_uncorrectable_discards(int port, string what, bit must_count = 1'b1);
      logic [31:0] value;
      int low = 0;
      int high = 0;
      int total = 0;
      int replay;
      int uncorrectable;
      ref_model.count_discards();
      for (int c = 0; c < 3; c++) begin
        low += ref_model.dropped_certain[port][c];
        high += ref_model.dropped_certain[port][c] + ref_model.dropped_maybe[port][c];
        read_port_reg(port, 'h134 + 4 * c, value);
        total += int'(value);
        if (int'(value) > ref_model.dropped_certain[port][c] + ref_model.dropped_maybe[port][c])
          error($sformatf("%s: port %0d discard counter %0d is %0d, at most %0d expected", what,
                          port, c, value,
                          ref_model.dropped_certain[port][c] + ref_model.dropped_maybe[port][c]));
      end
      read_port_reg(port, 'h144, value);
      uncorrectable = int'(value);
      total += uncorrectable;
      read_port_reg(port, 'h140, value);
      replay = int'(value);
      total += replay;
      high += ref_model.replay_maybe[port];
      $display("%s: port %0d discards %0d in all, %0d uncorrectable and %0d replay, expected %0d to %0d",
               what, port, total, uncorrectable, replay, low, high);
      if (must_count && uncorrectable == 0)
        error($sformatf("%s: DISCARD_UNCORRECTABLE of port %0d is 0", what, port));
      if (total < low || total > high)
        error($sformatf("%s: port %0d discards %0d in all, expected %0d to %0d", what, port, total,
                        low, high));
    endtask

    // A Nak arriving while the scrubber corrects the word being replayed. The replay buffer's
    // next free word is brought just ahead of its scrub pointer, tlps written there are held
    // unaccepted while naks keep them replaying, and every word they occupy gets a single-bit
    // upset, so the scrubber corrects each of them between replay reads. The partner checks
    // that every replay repeats the first transmission bit for bit.
    static task test_nak_scrub_replay();
      int port = 2;
      int site;
      int ram;
      int words[$];
      logic stored[$];
      int bits[$];
      logic [31:0] corrected;
      logic [31:0] value;
      longint unsigned mark;
      longint unsigned hit;
      setup(0);
      site = ram_of(int'(MEM_REPLAY), port);
      if (site < 0) begin
        error($sformatf("found no replay buffer of port %0d", port));
        return;
      end
      ram = scrub_mem_of(upset_site_path[site]);
      ref_model.raise(port, ERR_CORR_INTERNAL);

      // next free word a few words ahead of the scrub pointer
      for (int i = 0; i < 400; i++) begin
        int ahead = (write_last_addr[ram] + 1 - scrub_pointer[ram] + 2 * scrub_mem_words[ram])
            % scrub_mem_words[ram];
        int received = lp[port].tlps_received;
        if (write_last_addr[ram] >= 0 && ahead >= 1 && ahead <= 3) break;
        ep[3].mem_write(bar0(port, 'h3000 + 'h40 * (i % 64)), pattern(64, 500 + i));
        while (lp[port].tlps_received == received) @(tick);
      end
      repeat (50) @(tick);

      // tlps held in the replay buffer
      cpu.reg_read('h028, corrected);
      lp[port].corrupt_rx = 1_000_000;
      mark = cycle;
      for (int i = 0; i < 6; i++) ep[3].mem_write(bar0(port, 'h100 * i), pattern(64, i));
      while (ep[3].issue_q.size() != 0) @(tick);
      repeat (400) @(tick);
      for (int w = 0; w < scrub_mem_words[ram]; w++)
      if (write_word_last[scrub_mem_base[ram]+w] > mark) words.push_back(w);
      if (words.size() == 0) begin
        error("no replay buffer word was written for the held tlps");
        return;
      end
      foreach (words[i]) begin
        logic value_bit;
        bits.push_back((words[i] * 7 + i) % upset_site_width[site]);
        peek_site(site, words[i], bits[i], value_bit);
        stored.push_back(value_bit);
        upset(site, words[i], bits[i]);
      end
      hit = cycle;

      // naks keep the replays going until the scrubber has been over every held word
      forever begin
        bit all = 1'b1;
        foreach (words[i]) if (scrub_word_last[scrub_mem_base[ram]+words[i]] <= hit) all = 1'b0;
        if (all || cycle - hit > longint'((scrub_mem_words[ram] + 4) * SCRUB_INTERVAL)) break;
        lp[port].nak_storm = 1;
        repeat (100) @(tick);
      end
      lp[port].corrupt_rx = 0;
      wait_idle(50000);

      foreach (words[i]) begin
        logic now;
        if (scrub_word_last[scrub_mem_base[ram]+words[i]] <= hit) begin
          error($sformatf("replay word %0d was not scrubbed during the replays", words[i]));
          continue;
        end
        peek_site(site, words[i], bits[i], now);
        if (now !== stored[i]) error($sformatf("replay word %0d not written back", words[i]));
      end
      $display("nak_scrub_replay: %0d held words, %0d naks, %0d scrub corrections within %0d cycles of a replay read of their word",
               words.size(), lp[port].naks_sent, fixes_near_read[ram], NEAR_CYCLES);
      if (fixes_near_read[ram] == 0)
        error("no scrub correction met a replay read of the same word");
      cpu.reg_read('h02C, value);
      if (value != 0) error($sformatf("ECC_UNCORRECTABLE %0d after single-bit upsets", value));
      cpu.reg_read('h028, value);
      if (value - corrected < words.size())
        error($sformatf("ECC_CORRECTED rose by %0d for %0d corrupted words", value - corrected,
                        words.size()));
    endtask

    // one copy of a triplicated register upset: counted once in UPSET_COUNT, logged with its
    // group and port in UPSET_LAST, and outvoted without disabling a link
    static task tmr_upset_checked(int site, int bit_index, int copy, output logic [31:0] last);
      string path = upset_site_path[site];
      int group = tmr_group(path);
      int port = path_has(path, "u_tracker") ? HOST_PORT : site_port(path);
      logic [31:0] count;
      logic [31:0] value;
      cpu.reg_write('h040, 32'hFF);
      cpu.reg_write('h048, 32'h8000_0000);
      cpu.reg_read('h044, count);
      upset(site, 0, bit_index, copy);
      repeat (8) @(tick);
      if (link_disable_seen != '0)
        error($sformatf("%s: an upset disabled links %b", path, link_disable_seen));
      cpu.reg_read('h044, value);
      if (value != count + 1)
        error($sformatf("%s: UPSET_COUNT went from %0d to %0d", path, count, value));
      cpu.reg_read('h048, last);
      if (!last[31]) error($sformatf("%s: UPSET_LAST not valid", path));
      else begin
        if (group >= 0 && int'(last[2:0]) != group)
          error($sformatf("%s: UPSET_LAST %h, expected group %0d", path, last, group));
        if (int'(last[11:8]) != port)
          error($sformatf("%s: UPSET_LAST %h, expected port %0d", path, last, port));
        if (int'(last[11:8]) < NUM_ROOT_PORTS) ref_model.raise(int'(last[11:8]), ERR_CORR_INTERNAL);
      end
    endtask

    // one copy of every triplicated register upset in turn under traffic: each disagreement
    // counted once, logged with its group and port, and outvoted without disabling a link
    static task test_upset_tmr();
      int sites[$];
      logic [31:0] count;
      bit groups_seen[int];
      setup(0);
      begin
        string words[$];
        words.push_back("dut");
        find_sites(SITE_TMR, words, sites);
      end
      if (sites.size() == 0) error("no tmr register found");
      start_traffic(1, 4);
      foreach (sites[i]) begin
        logic [31:0] value;
        logic [31:0] last;
        string path = upset_site_path[sites[i]];
        int group = tmr_group(path);
        if (group < 0) error($sformatf("%s: tmr register of no known group", path));
        tmr_upset_checked(sites[i], (i * 5) % upset_site_width[sites[i]], i % 3, last);
        if (last[31]) groups_seen[int'(last[2:0])] = 1'b1;
        cpu.reg_read('h040, value);
        if (group >= 0 && value[7:0] != 8'(1 << group))
          error($sformatf("%s: UPSET_STATUS %h, expected group %0d alone", path, value, group));
        else if (value[7:0] == 0) error($sformatf("%s: UPSET_STATUS clear", path));
        if (i % 16 == 15) start_traffic(i, 1);
      end
      for (int g = 0; g < NUM_UPSET_GROUPS; g++)
      if (!groups_seen.exists(g)) error($sformatf("no upset logged in tmr group %0d", g));
      cpu.reg_read('h080, count);
      if (!count[18]) error("INT_STATUS UPSET not set");
    endtask

    // the tmr group (wk_upset_e) of a register from its instance path, as the errors and
    // completion tracker chapters assign them, or -1
    static function int tmr_group(string path);
      if (path_has(path, "u_contained")) return int'(UPSET_CONTAIN);
      if (path_has(path, "u_next_transmit_seq")) return int'(UPSET_NEXT_TRANSMIT_SEQ);
      if (path_has(path, "u_ackd_seq")) return int'(UPSET_ACKD_SEQ);
      if (path_has(path, "u_next_rcv_seq")) return int'(UPSET_NEXT_RCV_SEQ);
      if (path_has(path, "u_prescaler")) return int'(UPSET_PRESCALER);
      if (path_has(path, "u_ticks") || path_has(path, "u_sweep.")) return int'(UPSET_TIME_BASE);
      if (path_has(path, "u_stamp")) return int'(UPSET_EXPIRY_STAMP);
      if (path_has(path, "u_state") || path_has(path, "u_departed") || path_has(path, "u_queued") ||
          path_has(path, "u_purged") || path_has(path, "u_pick"))
        return int'(UPSET_TAG_STATE);
      return -1;
    endfunction

    // A single-bit upset in one word of every ram, in the word its scrubber takes next, each
    // counted, logged and written back. Then single-bit upsets in every word that held tlps
    // occupy in a replay buffer, input stores and reassembly pools, read out corrected.
    static task test_ecc_single();
      int sites[$];
      bit kinds_seen[int];
      logic [31:0] corrected;
      logic [31:0] value;
      setup(0);
      block_rams(sites);
      if (sites.size() == 0) error("no ram found");
      foreach (sites[i]) begin
        scrub_upset(sites[i], i, 1'b0);
        kinds_seen[mem_kind(upset_site_path[sites[i]])] = 1'b1;
      end
      for (int k = 0; k <= int'(MEM_DMABUF); k++)
      if (!kinds_seen.exists(k)) error($sformatf("no ram of kind %s found", kind_name(k)));

      // held tlps read out through single-bit errors
      cpu.reg_read('h028, corrected);
      begin
        int src = 1;
        int dst = 4;
        int flooded = 0;
        int sites_held[$];
        longint unsigned mark;
        sites_held.push_back(ram_of(int'(MEM_POOL_BANK0), dst));
        sites_held.push_back(ram_of(int'(MEM_POOL_BANK1), dst));
        sites_held.push_back(ram_of(int'(MEM_VOQ_BANK0), src));
        sites_held.push_back(ram_of(int'(MEM_VOQ_BANK1), src));
        sites_held.push_back(ram_of(int'(MEM_VOQ_DESC), src));
        sites_held.push_back(ram_of(int'(MEM_VOQ_LINK), src));
        hold_writes(src, dst, 48, 7, mark);
        foreach (sites_held[i]) begin
          int words[$];
          if (sites_held[i] < 0) begin
            error("a ram of the held path was not found");
            continue;
          end
          held_words(scrub_mem_of(upset_site_path[sites_held[i]]), mark, words);
          upset_words(sites_held[i], words, 1'b0);
          flooded += words.size();
        end
        lp[dst].hold_tx = 1'b0;
        wait_idle(100000);
        cpu.reg_read('h028, value);
        $display("ecc_single: %0d held words upset, ECC_CORRECTED rose by %0d", flooded,
                 value - corrected);
        if (flooded == 0) error("no held word found in the pool or input store");
        if (value - corrected < flooded)
          error($sformatf("ECC_CORRECTED rose by %0d for %0d upset words read out",
                          value - corrected, flooded));
        if (link_disable_seen != '0) error($sformatf("links %b disabled", link_disable_seen));
        ref_model.raise(src, ERR_CORR_INTERNAL);
        ref_model.raise(dst, ERR_CORR_INTERNAL);
      end
      start_traffic(3, 2);
      wait_idle(100000);
      cpu.reg_read('h02C, value);
      if (value != 0) error($sformatf("ECC_UNCORRECTABLE %0d after single-bit upsets", value));
    endtask

    // A double-bit error in each kind of ram. First in the word its scrubber takes next, one
    // kind per root port and every kind of the host port: the root port contained with
    // ERR_UNCORR_INTERNAL, the host port reporting HOST_ERROR. Then in every word that held tlps
    // occupy: no corrupted tlp delivered, the owning port contained and the discards counted.
    static task test_ecc_double();
      int root_kinds[] = '{
          int'(MEM_REPLAY),
          int'(MEM_VOQ_BANK0),
          int'(MEM_VOQ_BANK1),
          int'(MEM_VOQ_FREE),
          int'(MEM_VOQ_LINK),
          int'(MEM_VOQ_DESC),
          int'(MEM_POOL_BANK0),
          int'(MEM_POOL_BANK1)
      };
      logic [31:0] value;
      setup(0);

      // found by the scrubber
      foreach (root_kinds[k]) begin
        int site = ram_of(root_kinds[k], k);
        if (site < 0) begin
          error($sformatf("no %s ram of port %0d found", kind_name(root_kinds[k]), k));
          continue;
        end
        ref_model.raise(k, ERR_UNCORR_INTERNAL);
        scrub_upset(site, k, 1'b1);
        wait_contained(k, 5'(ERR_UNCORR_INTERNAL));
        release_port(k);
      end
      for (int kind = 0; kind <= int'(MEM_DMABUF); kind++) begin
        int site = ram_of(kind, HOST_PORT);
        if (kind == int'(MEM_REPLAY)) continue;
        if (site < 0) begin
          error($sformatf("no %s ram of the host port found", kind_name(kind)));
          continue;
        end
        scrub_upset(site, kind, 1'b1);
        cpu_round_trip(kind % NUM_ROOT_PORTS, 'h700, 16, kind);
      end
      if (link_disable_seen != '0) error($sformatf("links %b disabled", link_disable_seen));

      // held tlps read out through double-bit errors
      uncorrectable_replay(0);
      uncorrectable_held(int'(MEM_VOQ_BANK0), 1, 1, 4);
      uncorrectable_held(int'(MEM_VOQ_BANK1), 2, 2, 5);
      uncorrectable_held(int'(MEM_VOQ_DESC), 3, 3, 6);
      uncorrectable_held(int'(MEM_POOL_BANK0), 6, 0, 6);
      uncorrectable_held(int'(MEM_POOL_BANK1), 7, 1, 7);
      start_traffic(2, 2);
    endtask

    // tlps from src held toward dst, with a double-bit error in every held word of one ram of
    // port owner, then released
    static task uncorrectable_held(int kind, int owner, int src, int dst);
      int site = ram_of(kind, owner);
      int ram;
      int words[$];
      int rank[];
      int bytes;
      int bank = kind == int'(MEM_POOL_BANK1) ? 1 : 0;
      int held_tlps;
      int found_at_stop;
      int found_at_end;
      bit pool = kind == int'(MEM_POOL_BANK0) || kind == int'(MEM_POOL_BANK1);
      logic [31:0] value;
      longint unsigned mark;
      longint unsigned first;
      longint unsigned hit;
      longint unsigned start;
      string what = $sformatf("%s of port %0d", kind_name(kind), owner);
      if (site < 0) begin
        error($sformatf("no %s ram found", what));
        return;
      end
      ram = scrub_mem_of(upset_site_path[site]);
      if (pool) begin
        write_log_mem = scrub_mem_of(upset_site_path[ram_of(int'(MEM_POOL_BANK0), owner)]);
        write_log_word.delete();
        write_log_cycle.delete();
      end
      hold_writes(src, dst, 48, kind, mark);
      held_words(ram, mark, words);
      if (words.size() == 0) begin
        error($sformatf("%s: no word held", what));
        lp[dst].hold_tx = 1'b0;
        return;
      end

      // tlp of each pool cell, from the order of the bank 0 writes of the held writes
      if (pool) begin
        bytes = piece_bytes(bar0(dst, 'h2000), ep[src].mps() < 256 ? ep[src].mps() : 256);
        cell_order(write_log_mem, rank);
        write_log_mem = -1;
        held_tlps = tlps_of(ram, bank, words, rank, bytes, 1'b0);
      end

      first = cycle;
      upset_words(site, words, 1'b1);
      hit = cycle;
      $display("%s: %0d held words upset at cycles %0d to %0d", what, words.size(), first, hit);
      ref_model.raise(owner, ERR_UNCORR_INTERNAL);
      lp[dst].hold_tx = 1'b0;

      // a tlp counts as uncorrectable once the scrubber or a read has met one of its upset
      // words, and up to the stop that can be a few of them
      if (pool) begin
        start = cycle;
        while (!link_disable_seen[owner] && cycle - start < 20000) @(tick);
        found_at_stop = tlps_of(ram, bank, words, rank, bytes, 1'b1);
      end
      wait_contained(owner, 5'(ERR_UNCORR_INTERNAL), 20000);
      if (pool) found_at_end = tlps_of(ram, bank, words, rank, bytes, 1'b1);
      wait_flushed(50000, what);
      check_uncorrectable_discards(owner, what, kind != int'(MEM_VOQ_DESC));
      if (!pool)
        $display("%s: %0d of %0d upset words scrubbed before any read", what,
                 scrubbed_before_read(ram, words), words.size());
      if (pool) begin
        read_port_reg(owner, 'h144, value);
        $display("%s: %0d tlps of %0d bytes held with upset words, %0d found by the stop, %0d by the end of the sequence, %0d scrubbed first",
                 what, held_tlps, bytes, found_at_stop, found_at_end,
                 scrubbed_before_read(ram, words));
        if (int'(value) < found_at_stop || int'(value) > found_at_end)
          error($sformatf("%s: DISCARD_UNCORRECTABLE of port %0d is %0d, expected %0d to %0d", what,
                          owner, value, found_at_stop, found_at_end));
      end
      restore_words(site, words, hit);
      release_port(owner);
      wait_idle(50000);
      cpu_round_trip(owner, 'h900, 32, kind);
    endtask

    // bytes of one write piece as the store cuts it into cells, header included
    static function int piece_bytes(logic [63:0] addr, int payload);
      return (addr[63:32] != 0 ? 16 : 12) + payload;
    endfunction

    // Arrival number of the cell that each pool cell holds, from the log of its bank 0 writes,
    // or -1. Cells read out early are written again by later arrivals, so each cell takes the
    // number of its last write.
    static function void cell_order(int pool0, ref int rank[]);
      rank = new[scrub_mem_words[pool0]];
      foreach (rank[c]) rank[c] = -1;
      foreach (write_log_word[i]) rank[write_log_word[i]] = i;
    endfunction

    // the scrubber or a functional read has reached the word since its upset
    static function bit word_found(int ram, int word);
      int index = scrub_mem_base[ram] + word;
      if (!upset_time.exists(word)) return 1'b0;
      return scrub_word_last[index] > upset_time[word] || read_word_last[index] > upset_time[word];
    endfunction

    // Distinct tlps among upset pool words that hold beats of theirs, each word being the cell
    // of its own address and bank 1 holding beats 2 and 3, with found set only those that
    // word_found gives.
    static function int tlps_of(int ram, int bank, int words[$], int rank[], int bytes,
                                bit found);
      int cells = (bytes + 63) / 64;
      bit tlps[int];
      foreach (words[i]) begin
        if (rank[words[i]] < 0 || bytes - 64 * (rank[words[i]] % cells) <= 32 * bank) continue;
        if (found && !word_found(ram, words[i])) continue;
        tlps[rank[words[i]]/cells] = 1'b1;
      end
      return tlps.num();
    endfunction

    static function int scrubbed_before_read(int ram, int words[$]);
      int count = 0;
      foreach (words[i]) begin
        int index = scrub_mem_base[ram] + words[i];
        if (upset_time.exists(words[i]) && scrub_word_last[index] > upset_time[words[i]] &&
            (read_word_last[index] <= upset_time[words[i]] ||
             read_word_last[index] > scrub_word_last[index]))
          count++;
      end
      return count;
    endfunction

    // Writes held toward port dst fill its pool, and the scrubber finds a double-bit error in
    // the one held word of bank 0 that it reaches first, before any egress read. The port is
    // contained, the tlp holding the word is the only one in DISCARD_UNCORRECTABLE, and the
    // other held writes are counted by class.
    static task test_ecc_pool_scrub_one();
      int src = 1;
      int dst = 6;
      int site;
      int ram;
      int held[$];
      int words[$];
      int received;
      int index;
      bit seen;
      logic [31:0] uncorrectable;
      logic [31:0] value;
      longint unsigned mark;
      longint unsigned hit;
      string what = $sformatf("pool bank 0 of output %0d", dst);
      setup(2);
      site = ram_of(int'(MEM_POOL_BANK0), dst);
      if (site < 0) begin
        error($sformatf("no %s found", what));
        return;
      end
      ram = scrub_mem_of(upset_site_path[site]);
      cpu.reg_read('h02C, uncorrectable);
      cpu.reg_write('h030, 32'h8000_0000);
      cpu.reg_write('h080, 32'hFFFF_FFFF);

      // 256-byte writes at MPS 512 take five cells each and share none
      received = lp[dst].tlps_received;
      hold_writes(src, dst, 32, 12, mark);
      wait_scrub_ack(ram);
      held_words(ram, mark, held);
      if (held.size() == 0) begin
        error($sformatf("%s: no word held", what));
        lp[dst].hold_tx = 1'b0;
        return;
      end
      words.push_back(held[0]);
      foreach (held[i])
      if ((held[i] - scrub_pointer[ram] + scrub_mem_words[ram]) % scrub_mem_words[ram] <
          (words[0] - scrub_pointer[ram] + scrub_mem_words[ram]) % scrub_mem_words[ram])
        words[0] = held[i];
      index = scrub_mem_base[ram] + words[0];

      ref_model.raise(dst, ERR_UNCORR_INTERNAL);
      upset_words(site, words, 1'b1);
      hit = cycle;
      $display("%s: word %0d of %0d held words upset at cycle %0d, scrub pointer %0d", what,
               words[0], held.size(), hit, scrub_pointer[ram]);
      wait_scrub_visit(ram, words[0], hit, (scrub_mem_words[ram] + 4) * SCRUB_INTERVAL, seen);
      if (!seen) begin
        error($sformatf("%s: word %0d not scrubbed within %0d cycles", what, words[0],
                        cycle - hit));
        lp[dst].hold_tx = 1'b0;
        return;
      end
      if (read_word_last[index] > hit)
        error($sformatf("%s: word %0d was read at cycle %0d, before the scrubber found it", what,
                        words[0], read_word_last[index]));
      wait_contained(dst, 5'(ERR_UNCORR_INTERNAL), 20000);
      if (lp[dst].tlps_received != received)
        error($sformatf("port %0d took %0d packets while held", dst,
                        lp[dst].tlps_received - received));
      lp[dst].hold_tx = 1'b0;
      wait_flushed(50000, what);

      check_uncorrectable_discards(dst, what);
      read_port_reg(dst, 'h144, value);
      if (value != 1)
        error($sformatf("%s: DISCARD_UNCORRECTABLE of port %0d is %0d, expected 1 for the tlp holding word %0d",
                        what, dst, value, words[0]));
      cpu.reg_read('h02C, value);
      if (value - uncorrectable != 1)
        error($sformatf("%s: ECC_UNCORRECTABLE went from %0d to %0d for one upset word", what,
                        uncorrectable, value));
      cpu.reg_read('h030, value);
      if ((value & 32'h803F_F1FF) !=
          ecc_last_value(int'(MEM_POOL_BANK0), dst, words[0], 1'b1, 1'b1))
        error($sformatf("%s: ECC_LAST %h, expected %h", what, value,
                        ecc_last_value(int'(MEM_POOL_BANK0), dst, words[0], 1'b1, 1'b1)));

      restore_words(site, words, hit);
      release_port(dst);
      wait_idle(50000);
      cpu_round_trip(dst, 'h900, 32, 13);
      start_traffic(6, 2);
    endtask

    // A double-bit error in a pool word that holds no tlp and in a free-list word that the
    // stack has not reached since initialization, each left in place for two whole scrub passes
    // after the scrubber first reports it. Each is counted once in ECC_UNCORRECTABLE and
    // contains its port once, and traffic through both ports afterwards is intact.
    static task test_scrub_dbe_once();
      int ports[2] = '{3, 5};
      int kinds[2] = '{int'(MEM_POOL_BANK0), int'(MEM_VOQ_FREE)};
      int sites[2];
      int rams[2];
      int words[2];
      int visits[2] = '{0, 0};
      int contained[2] = '{0, 0};
      int longest = 0;
      logic [31:0] uncorrectable;
      logic [31:0] status;
      logic [31:0] value;
      longint unsigned links_up;
      longint unsigned last_visit[2];
      longint unsigned hit;
      longint unsigned start;
      reset_block();
      wait_links();
      links_up = cycle;
      cpu.enumerate(0, 1'b1, 1'b0);
      cpu.enable_devices();
      wait_idle(20000);

      foreach (ports[i]) begin
        sites[i] = ram_of(kinds[i], ports[i]);
        if (sites[i] < 0) begin
          error($sformatf("no %s of port %0d found", kind_name(kinds[i]), ports[i]));
          return;
        end
        rams[i] = scrub_mem_of(upset_site_path[sites[i]]);
        if (scrub_mem_words[rams[i]] > longest) longest = scrub_mem_words[rams[i]];
        set_port_msi(ports[i], host_addr(ports[i], 'hF00), 16'(16'h60 + i));
        ref_model.expect_block_msi(ports[i]);
        ref_model.raise(ports[i], ERR_UNCORR_INTERNAL);
      end

      // nothing goes to output 3, so the word its pool scrubber takes next holds no tlp
      wait_scrub_ack(rams[0]);
      words[0] = scrub_pointer[rams[0]];
      begin
        int index = scrub_mem_base[rams[0]] + words[0];
        if (write_word_last[index] > links_up && read_word_last[index] < write_word_last[index])
          error($sformatf("pool word %0d of output %0d holds a tlp", words[0], ports[0]));
      end

      // highest free-list word of input 5 that nothing has touched since initialization
      words[1] = -1;
      for (int w = scrub_mem_words[rams[1]] - 1; w >= 0 && words[1] < 0; w--) begin
        int index = scrub_mem_base[rams[1]] + w;
        if (write_word_last[index] < links_up && read_word_last[index] < links_up) words[1] = w;
      end
      if (words[1] < 0) begin
        error($sformatf("every free-list word of input %0d was used", ports[1]));
        return;
      end

      cpu.reg_read('h02C, uncorrectable);
      cpu.reg_write('h080, 32'hFFFF_FFFF);
      foreach (ports[i]) begin
        int one[$];
        one.push_back(words[i]);
        upset_words(sites[i], one, 1'b1);
      end
      hit = cycle;
      foreach (ports[i]) begin
        last_visit[i] = scrub_word_last[scrub_mem_base[rams[i]]+words[i]];
        $display("scrub_dbe_once: %s word %0d upset at cycle %0d", scrub_mem_path[rams[i]],
                 words[i], hit);
      end

      // the first report and two whole passes after it, each containment released at once
      start = cycle;
      while (visits[0] < 3 || visits[1] < 3) begin
        if (cycle - start > longint'((4 * longest + 8) * SCRUB_INTERVAL)) begin
          error($sformatf("scrub visits %0d and %0d of the upset words in %0d cycles", visits[0],
                          visits[1], cycle - start));
          break;
        end
        repeat (512) @(tick);
        foreach (ports[i]) begin
          longint unsigned seen = scrub_word_last[scrub_mem_base[rams[i]]+words[i]];
          if (seen != last_visit[i]) begin
            last_visit[i] = seen;
            visits[i]++;
            cpu.reg_read('h02C, value);
            $display("scrub_dbe_once: %s word %0d visit %0d at cycle %0d, ECC_UNCORRECTABLE %0d",
                     scrub_mem_path[rams[i]], words[i], visits[i], seen, value);
          end
        end
        cpu.reg_read('h080, status);
        foreach (ports[i])
        if (status[8+ports[i]]) begin
          contained[i]++;
          cpu.reg_write('h080, 32'(1) << (8 + ports[i]));
          wait_contained(ports[i], 5'(ERR_UNCORR_INTERNAL));
          release_port(ports[i]);
        end
      end

      // a containment from the last visit has ended by now
      repeat (4000) @(tick);
      cpu.reg_read('h080, status);
      foreach (ports[i]) begin
        if (status[8+ports[i]]) contained[i]++;
        cpu.port_read(ports[i], 'h11C, value);
        if (value[0]) begin
          wait_contained(ports[i], 5'(ERR_UNCORR_INTERNAL));
          release_port(ports[i]);
        end
      end

      cpu.reg_read('h02C, value);
      $display("scrub_dbe_once: ECC_UNCORRECTABLE rose by %0d, ports contained %0d and %0d times, scrub reports %0d and %0d",
               value - uncorrectable, contained[0], contained[1], scrub_dbes[rams[0]],
               scrub_dbes[rams[1]]);
      if (value - uncorrectable != 2)
        error($sformatf("ECC_UNCORRECTABLE went from %0d to %0d for two upset words", uncorrectable,
                        value));
      foreach (ports[i]) begin
        int index = scrub_mem_base[rams[i]] + words[i];
        if (contained[i] != 1)
          error($sformatf("port %0d contained %0d times for one upset %s word", ports[i],
                          contained[i], kind_name(kinds[i])));
        if (write_word_last[index] > hit || read_word_last[index] > hit)
          error($sformatf("%s word %0d was accessed after the upset, so it did not stay for the passes",
                          kind_name(kinds[i]), words[i]));
      end

      foreach (ports[i]) begin
        int one[$];
        one.push_back(words[i]);
        restore_words(sites[i], one, hit);
      end
      foreach (ports[i]) cpu_round_trip(ports[i], 'h900, 64, 20 + i);
      start_traffic(9, 2);
      wait_idle(100000);
    endtask

    // tlps the partner of port keeps rejecting stay in the replay buffer, every word they
    // occupy gets a double-bit error, and a nak replays them
    static task uncorrectable_replay(int port);
      int site = ram_of(int'(MEM_REPLAY), port);
      int ram;
      int words[$];
      int nullified;
      bit scrubbed_first = 1'b0;
      longint unsigned mark;
      longint unsigned hit;
      if (site < 0) begin
        error($sformatf("no replay buffer of port %0d found", port));
        return;
      end
      ram = scrub_mem_of(upset_site_path[site]);
      lp[port].corrupt_rx = 1_000_000;
      mark = cycle;
      for (int i = 0; i < 6; i++) ep[5].mem_write(bar0(port, 'h600 + 'h40 * i), pattern(64, 90 + i));
      while (ep[5].issue_q.size() != 0) @(tick);
      repeat (400) @(tick);
      for (int w = 0; w < scrub_mem_words[ram]; w++)
      if (write_word_last[scrub_mem_base[ram]+w] > mark) words.push_back(w);
      upset_words(site, words, 1'b1);
      hit = cycle;
      nullified = lp[port].nullified_received;
      ref_model.raise(port, ERR_UNCORR_INTERNAL);
      lp[port].nak_storm = 1;
      wait_contained(port, 5'(ERR_UNCORR_INTERNAL), 20000);
      lp[port].corrupt_rx = 0;

      // a scrub visit that finds an upset word before any replay read contains the port with
      // nothing nullified
      foreach (words[i])
      if (scrub_word_last[scrub_mem_base[ram]+words[i]] > hit) scrubbed_first = 1'b1;
      $display("replay buffer: %0d words upset, %0d nullified packets seen, scrubbed first %0d",
               words.size(), lp[port].nullified_received - nullified, scrubbed_first);
      if (!scrubbed_first && lp[port].nullified_received == nullified)
        error("replay buffer: no replayed tlp was ended with tx_nullify");
      wait_flushed(50000, "replay buffer");
      check_uncorrectable_discards(port, "replay buffer");
      restore_words(site, words, hit);
      release_port(port);
      wait_idle(50000);
      cpu_round_trip(port, 'h900, 32, 11);
    endtask

    // A double-bit error in every word of the DMA read-data buffer that completions wait to
    // read, while the requester's link is held. Each completion that carries such a word arrives
    // poisoned, every other one intact, the host port reports HOST_ERROR and nothing is
    // contained or discarded.
    static task test_ecc_dma_buffer();
      int port = 2;
      int site;
      int ram;
      int words[$];
      int read_after = 0;
      int poisoned = 0;
      int received;
      wk_ep_req reads[$];
      logic [31:0] uncorrectable;
      logic [31:0] host_uncorrectable;
      logic [31:0] value;
      longint unsigned mark;
      longint unsigned hit;
      setup(0);
      site = ram_of(int'(MEM_DMABUF), HOST_PORT);
      if (site < 0) begin
        error("no dma read-data buffer found");
        return;
      end
      ram = scrub_mem_of(upset_site_path[site]);
      cpu.reg_read('h02C, uncorrectable);
      cpu.reg_read('h09C, host_uncorrectable);
      cpu.reg_write('h030, 32'h8000_0000);
      cpu.reg_write('h080, 32'hFFFF_FFFF);

      // four 4 KB reads fill the buffer once the link toward their requester stops
      received = ep[port].received.size();
      mark = cycle;
      for (int i = 0; i < 4; i++) reads.push_back(ep[port].mem_read(host_addr(port, 'h1000 * i), 4096));
      while (ep[port].issue_q.size() != 0 || lp[port].tx_q.size() != 0) @(tick);
      repeat (64) @(tick);
      lp[port].hold_tx = 1'b1;
      for (int waited = 0; waited < 20000; waited += 256) begin
        int last_size = words.size();
        repeat (256) @(tick);
        held_words(ram, mark, words);
        if (words.size() != 0 && words.size() == last_size) break;
      end
      if (words.size() == 0) begin
        error("no completion data waited in the dma read-data buffer");
        lp[port].hold_tx = 1'b0;
        return;
      end

      ref_model.may_poison_reads(port);
      upset_words(site, words, 1'b1);
      hit = cycle;
      lp[port].hold_tx = 1'b0;
      wait_idle(100000);

      foreach (words[i])
      if (read_word_last[scrub_mem_base[ram]+words[i]] > hit) read_after++;
      for (int i = received; i < ep[port].received.size(); i++)
      if (ep[port].received[i].kind() == KIND_CPL && ep[port].received[i].ep()) poisoned++;
      $display("ecc_dma_buffer: %0d held words upset, %0d read back, %0d poisoned completions",
               words.size(), read_after, poisoned);
      if (read_after == 0) error("no upset word of the dma read-data buffer was read back");

      // a 128-byte completion spans at most five buffer words
      if (5 * poisoned < read_after)
        error($sformatf("%0d poisoned completions for %0d words read with a double-bit error",
                        poisoned, read_after));
      if (ref_model.poisoned_completions != poisoned)
        error($sformatf("the model matched %0d poisoned completions, the endpoint got %0d",
                        ref_model.poisoned_completions, poisoned));
      foreach (reads[i])
      if (reads[i] == null || !reads[i].done || reads[i].failed)
        error($sformatf("dma read %0d did not complete", i));

      cpu.reg_read('h02C, value);
      if (value - uncorrectable < read_after)
        error($sformatf("ECC_UNCORRECTABLE rose by %0d for %0d words read", value - uncorrectable,
                        read_after));
      cpu.reg_read('h030, value);
      if ((value & 32'h801F_F000) != ecc_last_value(int'(MEM_DMABUF), HOST_PORT, 0, 1'b1, 1'b0))
        error($sformatf("ECC_LAST %h after double-bit errors in the dma read-data buffer", value));
      begin
        bit upset_word = 1'b0;
        foreach (words[i]) if (int'(value[8:0]) == words[i]) upset_word = 1'b1;
        if (!upset_word) error($sformatf("ECC_LAST %h holds a word that was not upset", value));
      end
      cpu.reg_read('h080, value);
      if (!value[16]) error($sformatf("INT_STATUS %h without HOST_ERROR", value));
      cpu.reg_read('h09C, value);
      if (value != host_uncorrectable)
        error($sformatf("HOST_UNCORRECTABLE went from %0d to %0d, poisoned completions are not discarded",
                        host_uncorrectable, value));
      if (link_disable_seen != '0) error($sformatf("links %b disabled", link_disable_seen));
      restore_words(site, words, hit);
      start_traffic(4, 2);
    endtask

    // A double-bit error that the scrubber finds in each queue memory of the host input while
    // cpu writes and reads toward a held link wait there. The input reinitializes as after the
    // same error on a functional read: the reads it held end with SLVERR, the writes it held are
    // counted in HOST_UNCORRECTABLE, and the input then carries traffic again.
    static task test_ecc_scrub_host_queue();
      int port = 4;
      int kinds[] = '{int'(MEM_VOQ_LINK), int'(MEM_VOQ_DESC), int'(MEM_VOQ_FREE)};
      setup(0);
      foreach (kinds[k]) begin
        int site = ram_of(kinds[k], HOST_PORT);
        string what = $sformatf("%s of the host input", kind_name(kinds[k]));
        wk_axi_txn writes[$];
        wk_axi_txn reads[$];
        int held;
        logic [31:0] previous;
        logic [31:0] value;
        longint unsigned start;
        if (site < 0) begin
          error($sformatf("no %s found", what));
          continue;
        end
        cpu.reg_read('h09C, previous);

        // Thirty 256-byte writes take 180 cells at MPS 128 and output 4's pool holds 128, so
        // part of them and the reads behind them wait in input 8. Fewer than its posted
        // credits wait there, so the write channel stays open for the register accesses.
        lp[port].hold_tx = 1'b1;
        for (int i = 0; i < 30; i++) begin
          bytes_t data = pattern(256, k * 64 + i);
          cpu.start_write_bytes(bar0(port, 'h2000 + 'h100 * i), data, i % 8, writes);
        end
        repeat (3000) @(tick);
        for (int i = 0; i < 4; i++)
          reads.push_back(cpu.start_read(bar0(port, 'h8000 + 'h40 * i), 3, 4, 2'd1, 16 + i));
        repeat (1000) @(tick);
        foreach (writes[i])
        if (!writes[i].done) error($sformatf("%s: cpu write %0d not answered while held", what, i));

        held = ref_model.host_input_reinit();
        if (held < 8) error($sformatf("%s: %0d tlps wait toward port %0d", what, held, port));
        scrub_upset(site, k, 1'b1);
        repeat (2000) @(tick);
        lp[port].hold_tx = 1'b0;

        start = cycle;
        foreach (reads[i]) begin
          while (!reads[i].done && cycle - start < 50000) @(tick);
          if (!reads[i].done) error($sformatf("%s: cpu read %0d not answered", what, i));
          else if (reads[i].resp[0] != 2'b10)
            error($sformatf("%s: cpu read %0d queued at the host input answered with resp %0d",
                            what, i, reads[i].resp[0]));
        end
        wait_idle(100000);
        ref_model.count_discards();
        cpu.reg_read('h09C, value);
        $display("%s: HOST_UNCORRECTABLE rose by %0d to %0d, at most %0d expected", what,
                 value - previous, value, ref_model.host_uncorrectable_max);
        if (value == previous) error($sformatf("%s: no held write counted in HOST_UNCORRECTABLE", what));
        if (int'(value) > ref_model.host_uncorrectable_max)
          error($sformatf("%s: HOST_UNCORRECTABLE %0d, at most %0d expected", what, value,
                          ref_model.host_uncorrectable_max));
        ref_model.settle_dropped();
        if (link_disable_seen != '0) error($sformatf("%s: links %b disabled", what, link_disable_seen));
        cpu_round_trip(port, 'h900, 32, k);
      end
      start_traffic(5, 2);
    endtask

    // an upset in one copy of each time base and sweep register of the tracker (those outside the
    // per-tag stores) around the expiry of a request
    static task test_timer_upset_expiry();
      int port = 6;
      int sites[$];
      int limit = 64;
      setup(0);
      begin
        string words[$];
        words.push_back("tracker");
        find_sites(SITE_TMR, words, sites);
      end
      begin
        int shared[$];
        foreach (sites[i])
        if (site_port(upset_site_path[sites[i]]) == HOST_PORT) shared.push_back(sites[i]);
        sites = shared;
      end
      if (sites.size() == 0) begin
        error("no tmr register found in the completion tracker");
        return;
      end
      cpu.reg_write('h010, 32'd0);
      cpu.reg_write('h014, 32'(limit));
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 8;
      free_errors[port] |= NUM_ERR'(1) << ERR_CPL_TIMEOUT;
      ep[port].drop_requests = 1'b1;
      foreach (sites[i]) begin
        for (int offset = -2; offset <= 3; offset++) begin
          wk_axi_txn read = cpu.start_read(bar0(port, 'h80), 0, 4, 2'd1, 20);
          logic [31:0] count;
          logic [31:0] value;
          cpu.reg_read('h044, count);
          while (!read.addr_done) @(tick);
          wait_until(read.t_addr + longint'(limit + offset));
          upset(sites[i], 0, (offset + 2) * (upset_site_width[sites[i]] - 1) / 5,
                (i + offset + 2) % 3);
          cpu.wait_txn(read);
          cpu.reg_read('h044, value);
          if (value != count + 1)
            error($sformatf(
                  "%s at expiry offset %0d: UPSET_COUNT went from %0d to %0d",
                  upset_site_path[sites[i]],
                  offset,
                  count,
                  value
                  ));
        end
      end
      ep[port].drop_requests = 1'b0;
      wait_idle(20000);
    endtask

    // link disable set by software under traffic: no surprise down, and the first access after
    static task test_link_disable_mid();
      int port = 3;
      logic [31:0] control;
      setup(0);
      start_traffic(4, 6);
      repeat (250) @(tick);
      cpu.port_read(port, 'h070, control);
      cpu.port_write(port, 'h070, {16'h0, control[15:0]} | 32'h10);
      repeat (20) @(tick);
      if (!link_disable_seen[port]) error("link_disable low while Link Disable is set");
      wait_idle(50000);
      check_discards(port);
      queue_first_access(port, 21);
      cpu.port_write(port, 'h070, {16'h0, control[15:0]} & ~32'h10);
      first_cpu_access(port);
      wait_idle(50000);
      cpu_round_trip(port, 'h800, 100, 4);
    endtask
  endclass

endpackage
