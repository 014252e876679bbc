package wk_rc_reset_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;
  import wk_scrub_mon_pkg::*;

  // the largest memory has 512 words, and initialization writes one word of each memory per
  // cycle, so no channel may accept a transfer earlier than this after rst_n rises
  localparam int INIT_LOWER = 512;

  // every link_disable stays high for this long after rst_n rises
  localparam int LINK_HOLD = 8192;

  // steps 2 to 4 of one port's sequence with no other port flushing
  localparam int SEQUENCE_BOUND = 6088;

  // a request that reaches a blocked port is answered within this many cycles of its handshake
  localparam int BLOCKED_ANSWER = 512;

  // markers written before a reset, in registers that have no effect
  localparam logic [7:0] CACHE_LINE_MARK = 8'h10;
  localparam logic [31:0] ERR_MASK_MARK = 32'h0010_0000;

  typedef enum int {
    PORT_LINK_DOWN,
    PORT_HOT_RESET,
    PORT_LINK_DISABLE
  } port_reset_e;

  // memory initialization, and each reset alone in mid-traffic with an access right after it
  class wk_rc_reset extends wk_rc_corner;

    // Every memory is scrubbed once over from the first reset, with contents left random by
    // the simulator, and no scrub or register may see an error.
    static task test_init_scrub();
      longint unsigned acks_at_start[$];
      longint unsigned start;
      logic [31:0] value;
      bit disabled = 1'b0;
      bit done_all = 1'b0;

      // one pass takes 2^19 cycles, and the specification allows 2^20
      if (watchdog < 64'd1_500_000) watchdog = 64'd1_500_000;

      // the test shows nothing unless the memories start out random, so sample some bits while
      // the block is still held in its first reset, after a few cycles so that the upset sites
      // already wait for their events
      repeat (4) @(tick);
      begin
        int sites[$];
        int ones = 0;
        int zeros = 0;
        block_rams(sites);
        foreach (sites[i])
        if (i % 8 == 0)
          for (int word = 0; word < 16; word++) begin
            logic stored;
            peek_site(sites[i], word, (word * 37) % upset_site_width[sites[i]], stored);
            if (stored === 1'b1) ones++;
            else if (stored === 1'b0) zeros++;
          end
        $display("init_scrub: %0d ones and %0d zeros sampled before the first reset ends", ones,
                 zeros);
        if (ones == 0 || zeros == 0) error("memory contents are not random before the first reset");
      end
      reset_block();
      acks_at_start = scrub_acks;
      start = cycle;
      wait_links();

      while (!done_all && cycle - start < longint'(1 << 20) + 8192) begin
        repeat (1024) @(tick);
        if (link_disable_seen != '0 && !disabled) begin
          error($sformatf("links %b disabled with no error injected", link_disable_seen));
          disabled = 1'b1;
        end
        done_all = 1'b1;
        foreach (scrub_mem_path[m])
        if (scrub_acks[m] - acks_at_start[m] < longint'(scrub_mem_words[m])) done_all = 1'b0;
      end
      if (!done_all) error("some memory was not scrubbed over within 2^20 cycles of reset");
      $display("init_scrub: %0d memories scrubbed over in %0d cycles", scrub_mem_path.size(),
               cycle - start);

      // per memory, as seen at its scrub port
      foreach (scrub_mem_path[m])
        if (scrub_sbes[m] != 0 || scrub_dbes[m] != 0)
          error($sformatf(
                "%s: %0d corrected and %0d uncorrectable words after reset",
                scrub_mem_path[m],
                scrub_sbes[m],
                scrub_dbes[m]
                ));

      // block registers
      for (int waited = 0; waited < 4; waited++) begin
        cpu.reg_read('h024, value);
        if (value != 0) break;
        repeat (1024) @(tick);
      end
      if (value == 0) error("SCRUB_PASSES did not advance after every word was scrubbed");
      cpu.reg_read('h028, value);
      if (value != 0) error($sformatf("ECC_CORRECTED %0d after reset", value));
      cpu.reg_read('h02C, value);
      if (value != 0) error($sformatf("ECC_UNCORRECTABLE %0d after reset", value));
      cpu.reg_read('h030, value);
      if (value[31]) error($sformatf("ECC_LAST %h valid after reset", value));
      cpu.reg_read('h09C, value);
      if (value != 0) error($sformatf("HOST_UNCORRECTABLE %0d after reset", value));
      cpu.reg_read('h080, value);
      if (value[17:16] != 2'b00 || value[15:8] != 8'h00)
        error($sformatf("INT_STATUS %h after reset", value));

      // root ports
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        read_port_reg(p, 'h11C, value);
        if (value[1:0] != 2'b00)
          error($sformatf("port %0d CONTAIN_STATUS %h after reset", p, value));
        read_port_reg(p, 'h108, value);
        if (value[ERR_CORR_INTERNAL] || value[ERR_UNCORR_INTERNAL])
          error($sformatf("port %0d ERR_STATUS %h after reset", p, value));
      end

      // the block then carries traffic
      cpu.enumerate(0, 1'b1, 1'b0);
      cpu.enable_devices();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) cpu_round_trip(p, 'h400, 32, p);
      start_traffic(2, 2);
    endtask

    // A register, a former memory window and a bus 0 header read presented in the first cycle
    // after a block reset in mid-traffic. None is taken before initialization can have ended,
    // and they then see the reset values.
    static task test_reset_block_kept();
      int port = 2;
      logic [63:0] old_bar;
      logic [31:0] value;
      longint unsigned released;
      longint unsigned first_active = 0;
      wk_axi_txn first[$];
      setup(0);

      // state that a block reset must not keep
      old_bar = bar0(0, 'h100);
      cpu.reg_write('h014, 32'h0000_1234);
      cpu.reg_write('h018, 32'h0000_0020);
      cpu.reg_write('h01C, 32'h0000_0800);
      cpu.reg_write('h020, 32'h0000_0000);
      cpu.reg_write('h0A0, 32'h0000_3000);
      cpu.reg_write('h084, 32'h0000_FF00);
      begin
        logic [1:0] resp;
        cpu.cfg_write(8'h00, 5'(port + 1), 3'd0, 'h00C, 1, 32'(CACHE_LINE_MARK), resp);
      end
      cpu.port_write(port, 'h10C, ERR_MASK_MARK);
      start_traffic(3, 4);
      repeat (150) @(tick);
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      wait_idle(50000);

      // block reset with traffic and cpu reads in flight
      start_traffic(4, 4);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        if (p != port) void'(cpu.start_read(bar0(p, 'h100), 7, 4, 2'd1, p));
      repeat (200) @(tick);
      reset_request = 1'b1;
      repeat (4) @(tick);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        ep[p].reset();
        lp[p].tx_q.delete();
        lp[p].rx_q.delete();
      end
      reset_request = 1'b0;
      @(tick);
      released = cycle;
      first.push_back(cpu.start_read(REG_BASE + 64'h014, 0, 2, 2'd1, 3));
      first.push_back(cpu.start_read(old_bar, 0, 2, 2'd1, 4));
      first.push_back(cpu.start_read(cpu.ecam(8'h00, 5'(port + 1), 3'd0, 'h00C), 0, 2, 2'd1, 5));

      // no partner can reach DL_Active without the block's InitFC DLLPs
      foreach (first[i])
        while (!first[i].done) begin
          for (int p = 0; p < NUM_ROOT_PORTS; p++)
          if (lp[p].dl_active && first_active == 0) first_active = cycle;
          @(tick);
        end
      foreach (first[i]) begin
        if (first[i].t_addr - released < longint'(INIT_LOWER))
          error($sformatf(
                "read %0d accepted %0d cycles after reset, before initialization ended",
                i,
                first[i].t_addr - released
                ));
        if (first[i].t_addr - released > longint'(INIT_CYCLES + 16))
          error($sformatf("read %0d accepted %0d cycles after reset", i, first[i].t_addr - released
                ));
      end
      if (first_active != 0 && first_active - released < longint'(INIT_LOWER))
        error($sformatf("a link reached DL_Active %0d cycles after reset", first_active - released
              ));
      $display("reset_block_kept: first reads accepted %0d, %0d and %0d cycles after reset",
               first[0].t_addr - released, first[1].t_addr - released, first[2].t_addr - released);
      if (cycle - released >= longint'(LINK_HOLD))
        error($sformatf("first reads took %0d cycles after reset", cycle - released));
      else if (link_disable_seen != '1)
        error($sformatf(
              "links %b enabled %0d cycles after reset", ~link_disable_seen, cycle - released));
      if (first[0].resp[0] != 2'b00 || beat_dword(first[0]) != 32'h0000_C350)
        error(
            $sformatf(
            "CPL_TIMEOUT read resp %0d value %h after reset", first[0].resp[0], beat_dword(first[0])
            ));
      if (first[1].resp[0] != 2'b11)
        error($sformatf(
              "read of a former window gave resp %0d, windows must be closed", first[1].resp[0]));
      value = beat_dword(first[2]);
      if (first[2].resp[0] != 2'b00 || value[7:0] != 8'h00)
        error($sformatf(
              "port %0d Cache Line Size read resp %0d value %h after reset",
              port,
              first[2].resp[0],
              value[7:0]
              ));

      // block registers at their reset values
      check_reg('h010, 32'h0000_017F, "CPL_PRESCALE");
      check_reg('h018, 32'h0000_0040, "CLAIM_WAIT");
      check_reg('h01C, 32'h0000_FFFF, "STALL_LIMIT");
      check_reg('h020, 32'h0000_0001, "SCRUB_CONTROL");
      check_reg('h028, 32'h0, "ECC_CORRECTED");
      check_reg('h02C, 32'h0, "ECC_UNCORRECTABLE");
      check_reg('h030, 32'h0, "ECC_LAST");
      check_reg('h040, 32'h0, "UPSET_STATUS");
      check_reg('h044, 32'h0, "UPSET_COUNT");
      check_reg('h084, 32'h0, "INT_ENABLE");
      check_reg('h090, 32'h0, "HOST_DISCARDS");
      check_reg('h094, 32'h0, "HOST_TIMEOUTS");
      check_reg('h09C, 32'h0, "HOST_UNCORRECTABLE");
      check_reg('h0A0, 32'h0001_86A0, "PEER_AGE_LIMIT");
      check_reg('h0A4, 32'h0, "PEER_AGED");
      check_reg('h0B0, 32'h0, "HOST_STALE");
      cpu.reg_read('h080, value);
      if (value[15:8] != 8'h00) error($sformatf("INT_STATUS %h after reset", value));
      if (irq_seen) error("irq high after reset");

      // root ports at their reset values, the contained one released
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        check_port_reg(p, 'h004, 32'h0010_0000, "Command and Status");
        check_port_reg(p, 'h018, 32'h0, "bus numbers", 32'h00FF_FFFF);
        check_port_reg(p, 'h020, 32'h0, "memory window");
        check_port_reg(p, 'h108, 32'h0, "ERR_STATUS");
        check_port_reg(p, 'h10C, 32'h0, "ERR_MASK");
        check_port_reg(p, 'h110, 32'h002D_8B00, "ERR_SEVERITY");
        check_port_reg(p, 'h114, 32'h002D_8900, "CONTAIN_ENABLE");
        check_port_reg(p, 'h11C, 32'h0, "CONTAIN_STATUS");
        check_port_reg(p, 'h120, 32'h0, "HDR_LOG_STATUS");
        for (int c = 0; c < 6; c++) check_port_reg(p, 'h134 + 4 * c, 32'h0, "discard counter");
      end

      // enumeration and traffic again
      wait_links();
      if (link_disable_seen != '0)
        error($sformatf("links %b disabled after they came back", link_disable_seen));
      cpu.enumerate(0, 1'b1, 1'b0);
      cpu.enable_devices();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) cpu_round_trip(p, 'h500, 48, 20 + p);
      start_traffic(5, 2);
    endtask

    // the dword of a one-beat read at its address lane
    static function logic [31:0] beat_dword(wk_axi_txn txn);
      if (txn.data.size() == 0) return 'x;
      return txn.data[0][32*int'(txn.addr[3:2])+:32];
    endfunction

    static task check_reg(int offset, logic [31:0] expected, string name);
      logic [31:0] value;
      cpu.reg_read(offset, value);
      if (value != expected)
        error($sformatf("%s reads %h after reset, expected %h", name, value, expected));
    endtask

    static task check_port_reg(int port, int offset, logic [31:0] expected, string name,
                               logic [31:0] mask = '1);
      logic [31:0] value;
      read_port_reg(port, offset, value);
      if ((value & mask) != expected)
        error($sformatf("port %0d %s reads %h after reset, expected %h", port, name, value, expected
              ));
    endtask

    // Link down, hot reset and Link Disable of one port in turn, each in mid-traffic. The
    // configuration space, error log and counters of the port are kept, its TLPs, sequence
    // numbers and partner credits are lost, each request gets the answer of a blocked port,
    // and the port carries traffic from the first cycle its link is back.
    static task test_reset_port_kept();
      int port = 6;
      logic [31:0] value;
      logic [31:0] log_status;
      wk_axi_txn read;
      setup(0);
      free_errors[port] |= NUM_ERR'(1) << ERR_CPL_TIMEOUT;

      // an error log and configuration values to keep
      cpu.reg_write('h010, 32'd3);
      cpu.reg_write('h014, 32'd200);
      ep[port].drop_requests = 1'b1;
      read = cpu.start_read(bar0(port, 'h40), 0, 2, 2'd1, 9);
      cpu.wait_txn(read);
      if (read.resp[0] != 2'b10) error($sformatf("timed-out read gave resp %0d", read.resp[0]));
      ep[port].drop_requests = 1'b0;
      cpu.reg_write('h010, 32'h0000_017F);
      cpu.reg_write('h014, 32'h0000_C350);
      begin
        logic [1:0] resp;
        cpu.cfg_write(8'h00, 5'(port + 1), 3'd0, 'h00C, 1, 32'(CACHE_LINE_MARK), resp);
      end
      cpu.port_write(port, 'h10C, ERR_MASK_MARK);
      read_port_reg(port, 'h120, log_status);
      if (!log_status[31])
        error($sformatf("port %0d HDR_LOG_STATUS %h after a timeout", port, log_status));

      port_reset_round(port, PORT_LINK_DOWN, 1, log_status);
      port_reset_round(port, PORT_HOT_RESET, 2, log_status);
      port_reset_round(port, PORT_LINK_DISABLE, 3, log_status);
    endtask

    // A peer write, and with cpu_write a cpu write before it, that reach the blocked port once
    // its flush is over, each discarded and counted in DISCARD_POSTED of the port.
    static task blocked_writes_counted(int port, int writer, int seed, string what, bit cpu_write);
      logic [31:0] first;
      logic [31:0] second;
      logic [31:0] third;
      bytes_t data = pattern(32, seed);
      wk_axi_txn writes[$];
      read_port_reg(port, 'h134, first);
      second = first;
      if (cpu_write) begin
        cpu.start_write_bytes(bar0(port, 'h700), data, 47, writes);
        foreach (writes[i]) begin
          cpu.wait_txn(writes[i]);
          if (writes[i].resp[0] != 2'b00 ||
              writes[i].t_resp - writes[i].t_addr > longint'(BLOCKED_ANSWER))
            error($sformatf(
                  "%s: memory write to the blocked port gave resp %0d after %0d cycles",
                  what,
                  writes[i].resp[0],
                  writes[i].t_resp - writes[i].t_addr
                  ));
        end
        repeat (64) @(tick);
        read_port_reg(port, 'h134, second);
        if (second != first + 1)
          error($sformatf(
                "%s: a cpu write to blocked port %0d took DISCARD_POSTED from %0d to %0d",
                what,
                port,
                first,
                second
                ));
      end
      ep[writer].mem_write(bar0(port, 'h780), data);
      while (ep[writer].issue_q.size() != 0 || lp[writer].tx_q.size() != 0) @(tick);
      repeat (300) @(tick);
      read_port_reg(port, 'h134, third);
      if (third != second + 1)
        error($sformatf(
              "%s: a peer write to blocked port %0d took DISCARD_POSTED from %0d to %0d",
              what,
              port,
              second,
              third
              ));
    endtask

    // Link down, hot reset, Link Disable and containment of one port in turn, each followed by a
    // cpu write and a peer write to the blocked port once its flush has ended.
    static task test_reset_blocked_write();
      int port = 5;
      int writer = 1;
      setup(0);
      for (int round = 0; round < 4; round++) begin
        logic [31:0] control;
        string what;
        case (round)
          0: begin
            what = "link down";
            lp[port].train = 1'b0;
            while (lp[port].phy_up) @(tick);
          end
          1: begin
            what = "hot reset";
            cpu.port_read(port, 'h03C, control);
            cpu.port_write(port, 'h03C, control | 32'h0040_0000);
          end
          2: begin
            what = "link disable";
            cpu.port_read(port, 'h070, control);
            cpu.port_write(port, 'h070, {16'h0, control[15:0]} | 32'h10);
          end
          default: begin
            what = "containment";
            cpu.port_write(port, 'h118, 32'h1);
            wait_contained(port, 5'h1F);
          end
        endcase
        repeat (20) @(tick);
        wait_idle(50000);
        blocked_writes_counted(port, writer, 10 + round, what, 1'b1);
        case (round)
          0: lp[port].train = 1'b1;
          1: cpu.port_write(port, 'h03C, control & ~32'h0040_0000);
          2: cpu.port_write(port, 'h070, {16'h0, control[15:0]} & ~32'h10);
          default: release_port(port);
        endcase
        wait_links(NUM_ROOT_PORTS'(1) << port);
        wait_idle(50000);
        cpu_round_trip(port, 'h900, 16, round);
      end
    endtask

    // Peer reads from port 1 wait unanswered in port 2's forwarded-request table while port 1's
    // link goes down and comes back. Containment of port 2 then frees those entries without a
    // completion to port 1's new link and counts each in DISCARD_NONPOSTED of port 2, and after
    // the release the whole table takes new peer reads.
    static task test_peer_requester_reset();
      localparam int DELAY = 3000;
      int requester = 1;
      int completer = 2;
      int sizes[] = '{4, 16, 64, 200};
      int sources[] = '{0, 3, 4, 5};
      int taken;
      int received;
      int ur_before;
      logic [31:0] status;
      logic [31:0] discards_before;
      logic [31:0] discards_after;
      longint unsigned start;
      wk_ep_req first_read;
      wk_ep_req held[$];
      wk_ep_req reads[$];
      setup(0);

      // the completer's device takes the reads and never answers them
      ep[completer].drop_requests = 1'b1;
      taken = ep[completer].peer_reads_taken;
      foreach (sizes[i]) held.push_back(ep[requester].mem_read(bar0(completer, 'h100 * (i + 1)),
                                                               sizes[i]));
      start = cycle;
      while (ep[completer].peer_reads_taken - taken < sizes.size() && cycle - start < 2000) @(tick);
      if (ep[completer].peer_reads_taken - taken != sizes.size())
        error($sformatf(
              "%0d of %0d peer reads reached port %0d",
              ep[completer].peer_reads_taken - taken,
              sizes.size(),
              completer
              ));

      // link down of the requester's port, and accesses in the first cycle it is back
      lp[requester].train = 1'b0;
      while (lp[requester].phy_up) @(tick);
      repeat (20) @(tick);
      do cpu.port_read(requester, 'h11C, status); while (status[1]);
      foreach (held[i])
        if (!held[i].done || held[i].status != 3'b111)
          error($sformatf("peer read %0d was not ended by the link down", i));
      first_read = ep[requester].mem_read(host_addr(requester, 'h7000), 32);
      ep[requester].mem_write(bar0(3, 'h7000), pattern(32, 5));
      lp[requester].train = 1'b1;
      first_cpu_access(requester);
      wait_links(NUM_ROOT_PORTS'(1) << requester);
      received = ep[requester].received.size();
      ur_before = ep[requester].ur_received;

      // containment of the completer answers its table
      read_port_reg(completer, 'h138, discards_before);
      cpu.port_write(completer, 'h118, 32'h1);
      wait_contained(completer, 5'h1F);
      wait_idle(50000);
      read_port_reg(completer, 'h138, discards_after);
      if (discards_after - discards_before != 32'(sizes.size()))
        error($sformatf(
              "DISCARD_NONPOSTED of port %0d went from %0d to %0d, expected %0d more",
              completer,
              discards_before,
              discards_after,
              sizes.size()
              ));
      for (int i = received; i < ep[requester].received.size(); i++)
        if (ep[requester].received[i].kind() == KIND_CPL &&
            ep[requester].received[i].cpl_id() == port_id(completer))
          error($sformatf(
                "port %0d's new link got %s from the table of port %0d",
                requester,
                ep[requester].received[i].sprint(),
                completer
                ));
      if (ep[requester].ur_received != ur_before)
        error($sformatf("port %0d's endpoint got %0d ur completions after its link came back",
                        requester, ep[requester].ur_received - ur_before));
      if (!first_read.done || first_read.failed || first_read.status != CPL_SC)
        error($sformatf(
              "read sent in the first cycle port %0d was back: done %0d status %0d",
              requester,
              first_read.done,
              first_read.status
              ));

      // every entry of the table is free again: all the reads reach the device before the first
      // of them is answered
      ep[completer].drop_requests = 1'b0;
      release_port(completer);
      ep[completer].cpl_delay = DELAY;
      taken = ep[completer].peer_reads_taken;
      foreach (sources[s])
        for (int i = 0; i < PEER_TABLE_ENTRIES / 4; i++)
          reads.push_back(ep[sources[s]].mem_read(bar0(completer, 'h2000 + 'h100 * s + 8 * i), 8));
      start = cycle;
      while (ep[completer].peer_reads_taken - taken < PEER_TABLE_ENTRIES &&
             cycle - start < DELAY - 200)
        @(tick);
      if (ep[completer].peer_reads_taken - taken != PEER_TABLE_ENTRIES)
        error($sformatf(
              "%0d of %0d peer reads reached port %0d before the first answer",
              ep[completer].peer_reads_taken - taken,
              PEER_TABLE_ENTRIES,
              completer
              ));
      ep[completer].cpl_delay = 0;
      wait_idle(50000);
      foreach (reads[i]) begin
        check_single_answer(reads[i], $sformatf("table read %0d", i), 1'b0);
        if (reads[i].status != CPL_SC)
          error($sformatf("table read %0d ended with status %0d", i, reads[i].status));
      end
    endtask

    static task port_reset_round(int port, port_reset_e kind, int seed, logic [31:0] log_status);
      int other = (port + 1) % NUM_ROOT_PORTS;
      int writer = (port + 3) % NUM_ROOT_PORTS;
      int naks;
      int duplicates;
      int taken;
      logic [31:0] control;
      logic [31:0] value;
      logic [31:0] counts_before[6];
      longint unsigned start;
      wk_axi_txn early[$];
      wk_axi_txn late[$];
      wk_axi_txn late_write[$];
      wk_ep_req peers[$];
      string what = kind.name();

      for (int c = 0; c < 6; c++) read_port_reg(port, 'h134 + 4 * c, counts_before[c]);

      // requests toward the port, some of them taken by its device, which never answers them
      ep[port].drop_requests = 1'b1;
      taken = ep[port].peer_reads_taken;
      start_traffic(seed, 4);
      for (int i = 0; i < 2; i++)
        early.push_back(cpu.start_read(bar0(port, 'h300 + 'h40 * i), 0, 2, 2'd1, 40 + i));
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        if (p != port) peers.push_back(ep[p].mem_read(bar0(port, 'h1000 + 'h80 * p), 16));
      start = cycle;
      while (ep[port].peer_reads_taken - taken < 3 && cycle - start < 3000) @(tick);
      if (ep[port].peer_reads_taken - taken < 3)
        error($sformatf(
              "%s: only %0d peer reads reached port %0d",
              what,
              ep[port].peer_reads_taken - taken,
              port
              ));

      // the reset, and partner credits that the port can learn only from a new initialization
      start = cycle;
      lp[port].adv_hdr[0] = 4;
      lp[port].adv_data[0] = 32;
      case (kind)
        PORT_LINK_DOWN: begin
          lp[port].train = 1'b0;
          while (lp[port].phy_up) @(tick);
        end
        PORT_HOT_RESET: begin
          cpu.port_read(port, 'h03C, control);
          cpu.port_write(port, 'h03C, control | 32'h0040_0000);
        end
        default: begin
          cpu.port_read(port, 'h070, control);
          cpu.port_write(port, 'h070, {16'h0, control[15:0]} | 32'h10);
        end
      endcase
      repeat (20) @(tick);

      // requests that reach the blocked port
      late.push_back(cpu.start_read(bar0(port, 'h600), 0, 2, 2'd1, 44));
      late.push_back(cpu.start_read(cpu.ecam(cpu.sec_bus[port], 5'd0, 3'd0, 'h000), 0, 2, 2'd1, 45
                     ));
      late_write.push_back(start_cfg_write(
                           cpu.ecam(cpu.sec_bus[port], 5'd0, 3'd0, 'h03C), 32'h0000_0005, 46));
      foreach (late[i]) cpu.wait_txn(late[i]);
      foreach (late_write[i]) cpu.wait_txn(late_write[i]);
      if (late[0].resp[0] != 2'b10 || beat_dword(late[0]) != 32'hFFFF_FFFF)
        error($sformatf(
              "%s: memory read of the blocked port gave resp %0d data %h",
              what,
              late[0].resp[0],
              beat_dword(
                  late[0]
              )
              ));
      if (late[1].resp[0] != 2'b00 || beat_dword(late[1]) != 32'hFFFF_FFFF)
        error($sformatf(
              "%s: configuration read of the blocked port gave resp %0d data %h",
              what,
              late[1].resp[0],
              beat_dword(
                  late[1]
              )
              ));
      if (late_write[0].resp[0] != 2'b10)
        error(
            $sformatf(
            "%s: configuration write to the blocked port gave resp %0d", what, late_write[0].resp[0]
            ));
      foreach (late[i])
        if (late[i].t_resp - late[i].t_addr > longint'(BLOCKED_ANSWER))
          error($sformatf(
                "%s: read %0d of the blocked port answered after %0d cycles",
                what,
                i,
                late[i].t_resp - late[i].t_addr
                ));
      foreach (late_write[i])
        if (late_write[i].t_resp - late_write[i].t_addr > longint'(BLOCKED_ANSWER))
          error($sformatf(
                "%s: write %0d to the blocked port answered after %0d cycles",
                what,
                i,
                late_write[i].t_resp - late_write[i].t_addr
                ));

      // the other ports carry on
      cpu_round_trip(other, 'h600, 16, seed);

      // requests outstanding at the reset end with it, long before their timeout
      foreach (early[i]) begin
        while (!early[i].done && cycle - start < longint'(SEQUENCE_BOUND + BLOCKED_ANSWER)) @(tick);
        if (!early[i].done)
          error($sformatf("%s: outstanding read %0d not ended by the reset", what, i));
        else if (early[i].resp[0] != 2'b10 || beat_dword(early[i]) != 32'hFFFF_FFFF)
          error($sformatf(
                "%s: outstanding read %0d gave resp %0d data %h",
                what,
                i,
                early[i].resp[0],
                beat_dword(
                    early[i]
                )
                ));
      end
      wait_idle(50000);
      foreach (peers[i]) check_single_answer(peers[i], $sformatf("%s: peer read %0d", what, i));
      blocked_writes_counted(port, writer, seed, what, 1'b0);
      check_discards(port);

      // kept
      for (int c = 0; c < 6; c++) begin
        read_port_reg(port, 'h134 + 4 * c, value);
        if (value < counts_before[c])
          error($sformatf(
                "%s: port %0d counter %h went from %0d to %0d",
                what,
                port,
                'h134 + 4 * c,
                counts_before[c],
                value
                ));
      end
      read_port_reg(port, 'h120, value);
      if (value != log_status)
        error($sformatf(
              "%s: port %0d HDR_LOG_STATUS %h, %h was not kept", what, port, value, log_status));
      read_port_reg(port, 'h108, value);
      if (!value[ERR_CPL_TIMEOUT])
        error($sformatf("%s: port %0d ERR_STATUS %h, the error was not kept", what, port, value));
      read_port_reg(port, 'h10C, value);
      if (value != ERR_MASK_MARK)
        error($sformatf("%s: port %0d ERR_MASK %h, expected %h", what, port, value, ERR_MASK_MARK));
      read_port_reg(port, 'h00C, value);
      if (value[7:0] != CACHE_LINE_MARK)
        error(
            $sformatf(
            "%s: port %0d Cache Line Size %h, expected %h", what, port, value[7:0], CACHE_LINE_MARK
            ));
      read_port_reg(port, 'h11C, value);
      if (value[1:0] != 2'b00)
        error($sformatf("%s: port %0d CONTAIN_STATUS %h", what, port, value));

      // the first access when the link is back
      ep[port].drop_requests = 1'b0;
      queue_first_access(port, 40 + seed);
      naks = lp[port].naks_sent;
      duplicates = lp[port].duplicates_received;
      case (kind)
        PORT_LINK_DOWN: lp[port].train = 1'b1;
        PORT_HOT_RESET: cpu.port_write(port, 'h03C, control & ~32'h0040_0000);
        default: cpu.port_write(port, 'h070, {16'h0, control[15:0]} & ~32'h10);
      endcase
      first_cpu_access(port);
      wait_idle(50000);
      cpu_round_trip(port, 'h800, 64, seed);

      // more posted writes than the new credits allow at once, and numbering from 0 again
      for (int i = 0; i < 12; i++)
        ep[writer].mem_write(bar0(port, 'h2000 + 'h40 * i), pattern(64, 16 * seed + i));
      wait_idle(50000);
      if (lp[port].naks_sent != naks || lp[port].duplicates_received != duplicates)
        error($sformatf(
              "%s: port %0d partner sent %0d naks and saw %0d duplicates after the reset",
              what,
              port,
              lp[port].naks_sent - naks,
              lp[port].duplicates_received - duplicates
              ));
      check_discards(port);
    endtask
  endclass

endpackage
