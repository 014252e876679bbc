package wk_rc_stress_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;
  import wk_scrub_mon_pkg::*;

  // port resets, containment and upsets at random moments under random traffic
  class wk_rc_stress extends wk_rc_corner;
    typedef enum int {
      FAULT_LINK_DOWN,
      FAULT_HOT_RESET,
      FAULT_LINK_DISABLE,
      FAULT_CONTAIN,
      FAULT_RAM_UPSET,
      FAULT_TMR_UPSET,
      NUM_FAULTS
    } fault_e;

    localparam int FAULTS_PER_KIND = 2;
    localparam int TRAFFIC_DEPTH = 6;
    // 16-byte steps that leave room for a 256-byte request below the end of a 4 KB page
    localparam int PAGE_SLOTS = 240;
    localparam int SEQUENCE_BOUND = 6088;
    // cycles for the cpu to see the end through its CONTAIN_STATUS reads
    localparam int SEQUENCE_POLL_SLACK = 400;

    static bit traffic_on;
    static bit traffic_done;
    static int traffic_rounds;

    // Reads go only to addresses that no write of the test touches, because the order between
    // a read and another source's write to the same bytes is free. Each source also moves its
    // start address on with every request, because the model tells a delivered tlp from an
    // older one of the same pair that a fault may have dropped by its address. Every request
    // stays inside one 4 KB page.
    static task random_traffic();
      wk_axi_txn cpu_txns[$];
      int issued[NUM_PORTS];
      traffic_done   = 1'b0;
      traffic_rounds = 0;
      foreach (issued[p]) issued[p] = 0;
      while (traffic_on) begin
        traffic_rounds++;
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          int peer = (p + 1 + $urandom_range(NUM_ROOT_PORTS - 2)) % NUM_ROOT_PORTS;
          int size = 4 * $urandom_range(1, 64);
          int slot = issued[p] % PAGE_SLOTS;
          bit ro = 1'($urandom_range(1));
          bit ido = 1'($urandom_range(1));
          if (lp[p].tx_q.size() + ep[p].issue_q.size() >= TRAFFIC_DEPTH) continue;
          issued[p]++;
          case ($urandom_range(
              3
          ))
            0:
            ep[p].mem_write(bar0(peer, 'h4000 + 16 * slot), pattern(size, traffic_rounds * 8 + p),
                            ro, ido);
            1: ep[p].mem_write(host_addr(p, 16 * slot), pattern(size, traffic_rounds + p), ro, ido);
            2:
            if (ep[p].outstanding_count() < TRAFFIC_DEPTH)
              void'(ep[p].mem_read(bar0(peer, 'h8000 + 16 * slot), size, ro, ido));
            default:
            if (ep[p].outstanding_count() < TRAFFIC_DEPTH)
              void'(ep[p].mem_read(host_addr(p, 'h8000 + 16 * slot), size, ro, ido));
          endcase
        end

        while (cpu_txns.size() != 0 && cpu_txns[0].done) void'(cpu_txns.pop_front());
        if (cpu_txns.size() < 8) begin
          int p = $urandom_range(NUM_ROOT_PORTS - 1);
          int slot = issued[HOST_PORT] % PAGE_SLOTS;
          bytes_t data = pattern($urandom_range(1, 256), traffic_rounds);
          issued[HOST_PORT]++;
          cpu.start_write_bytes(bar0(p, 'hC000 + 16 * slot), data, $urandom_range(0, 15), cpu_txns);
          cpu_txns.push_back(
              cpu.start_read(
              bar0(p, 'hE000 + 16 * slot), $urandom_range(0, 3), 4, 2'd1, $urandom_range(16, 31)));
        end
        repeat ($urandom_range(16, 64)) @(tick);
      end
      traffic_done = 1'b1;
    endtask

    // The sequence of one port alone ends within SEQUENCE_BOUND cycles of its start, and no
    // stage reaches its bound in normal operation.
    static task wait_sequence_end(int port, longint unsigned start, string what);
      logic [31:0] status;
      forever begin
        cpu.port_read(port, 'h11C, status);
        if (!status[1]) break;
        if (cycle - start > longint'(SEQUENCE_BOUND) + longint'(SEQUENCE_POLL_SLACK)) begin
          error($sformatf(
                "%s: port %0d sequence still active after %0d cycles, CONTAIN_STATUS %h",
                what,
                port,
                cycle - start,
                status
                ));
          return;
        end
      end
      if (status[24:20] != 0)
        error($sformatf(
              "%s: port %0d CONTAIN_STATUS %h with FORCED or INCOMPLETE set", what, port, status));
    endtask

    // the endpoint's requests and a cpu read in the first cycle the port takes traffic again
    static task bring_back(int port);
      queue_first_access(port, 40 + port);
      fork
        begin
          first_cpu_access(port);
          $display("random_faults: port %0d back in DL_Active at cycle %0d", port, cycle);
        end
      join_none
    endtask

    static task fault_link_down(int port);
      longint unsigned start = cycle;
      lp[port].train = 1'b0;
      repeat ($urandom_range(50, 400)) @(tick);
      wait_sequence_end(port, start, "link down");
      bring_back(port);
      lp[port].train = 1'b1;
      wait_links(NUM_ROOT_PORTS'(1) << port);
    endtask

    static task fault_hot_reset(int port);
      logic [31:0] control;
      longint unsigned start;
      cpu.port_read(port, 'h03C, control);
      start = cycle;
      cpu.port_write(port, 'h03C, control | 32'h0040_0000);
      repeat (20) @(tick);
      if (!link_disable_seen[port])
        error($sformatf("hot reset: port %0d link_disable low with Secondary Bus Reset set", port));
      wait_sequence_end(port, start, "hot reset");
      repeat ($urandom_range(0, 300)) @(tick);
      bring_back(port);
      cpu.port_write(port, 'h03C, control & ~32'h0040_0000);
      wait_links(NUM_ROOT_PORTS'(1) << port);
    endtask

    static task fault_link_disable(int port);
      logic [31:0] control;
      longint unsigned start;
      cpu.port_read(port, 'h070, control);
      start = cycle;
      cpu.port_write(port, 'h070, {16'h0, control[15:0]} | 32'h10);
      repeat (20) @(tick);
      if (!link_disable_seen[port])
        error($sformatf("link disable: port %0d link_disable low with Link Disable set", port));
      wait_sequence_end(port, start, "link disable");
      repeat ($urandom_range(0, 300)) @(tick);
      bring_back(port);
      cpu.port_write(port, 'h070, {16'h0, control[15:0]} & ~32'h10);
      wait_links(NUM_ROOT_PORTS'(1) << port);
    endtask

    static task fault_contain(int port);
      longint unsigned start = cycle;
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      wait_sequence_end(port, start, "containment");
      repeat ($urandom_range(0, 300)) @(tick);
      bring_back(port);
      release_port(port);
    endtask

    // A single-bit upset in the word that the ram's scrubber takes next. Unless a functional
    // write replaces the word first, the error is counted at least once, because a functional
    // read may also find it before the scrubber writes it back.
    static task fault_ram_upset(int site);
      string path = upset_site_path[site];
      int ram = scrub_mem_of(path);
      int port = site_port(path);
      int width = upset_site_width[site];
      int bit_index = $urandom_range(width - 1);
      int word;
      logic stored;
      logic restored;
      logic [31:0] corrected;
      logic [31:0] uncorrectable;
      logic [31:0] value;
      longint unsigned hit;
      bit seen;
      cpu.reg_read('h028, corrected);
      cpu.reg_read('h02C, uncorrectable);
      wait_scrub_ack(ram);
      word = scrub_pointer[ram];
      peek_site(site, word, bit_index, stored);
      upset(site, word, bit_index);
      hit = cycle;
      wait_scrub_visit(ram, word, hit, 4 * SCRUB_INTERVAL, seen);
      if (!seen) begin
        error($sformatf("%s word %0d: not scrubbed within %0d cycles", path, word, cycle - hit));
        return;
      end
      repeat (8) @(tick);

      if (write_word_last[scrub_mem_base[ram]+word] < hit) begin
        peek_site(site, word, bit_index, restored);
        if (restored !== stored)
          error($sformatf(
                "%s word %0d: bit %0d not written back by the scrubber", path, word, bit_index));
        cpu.reg_read('h028, value);
        if (value == corrected)
          error($sformatf("%s word %0d: ECC_CORRECTED stayed at %0d", path, word, value));
      end
      cpu.reg_read('h02C, value);
      if (value != uncorrectable)
        error($sformatf(
              "%s word %0d: ECC_UNCORRECTABLE went from %0d to %0d after a single-bit upset",
              path,
              word,
              uncorrectable,
              value
              ));
      if (link_disable_seen != '0)
        error($sformatf("%s: a single-bit upset disabled links %b", path, link_disable_seen));
      if (port < NUM_ROOT_PORTS) ref_model.raise(port, ERR_CORR_INTERNAL);
    endtask

    static task fault_tmr_upset(int site);
      logic [31:0] last;
      tmr_upset_checked(site, $urandom_range(upset_site_width[site] - 1), $urandom_range(2), last);
    endtask

    // Faults one at a time under random peer, dma and cpu traffic, each kind twice in a random
    // order, at random ports and moments. The reference model checks every tlp and host response
    // throughout, and the end of the test compares the counters with it.
    static task test_random_faults();
      fault_e order[$];
      int rams[$];
      int tmrs[$];
      setup(1);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      ref_model.stale_axi_reads = 1'b1;
      block_rams(rams);
      begin
        string words[$];
        words.push_back("dut");
        find_sites(SITE_TMR, words, tmrs);
      end
      if (rams.size() == 0 || tmrs.size() == 0) error("no ram or tmr upset site found");

      for (int k = 0; k < int'(NUM_FAULTS); k++)
        for (int n = 0; n < FAULTS_PER_KIND; n++) order.push_back(fault_e'(k));
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = $urandom_range(i);
        fault_e swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end

      traffic_on = 1'b1;
      fork
        random_traffic();
      join_none
      foreach (order[i]) begin
        int port = $urandom_range(NUM_ROOT_PORTS - 1);
        int site = 0;
        string where;
        repeat ($urandom_range(200, 2000)) @(tick);
        case (order[i])
          FAULT_RAM_UPSET: site = rams[$urandom_range(rams.size()-1)];
          FAULT_TMR_UPSET: site = tmrs[$urandom_range(tmrs.size()-1)];
          default: ;
        endcase
        where = order[i] inside {FAULT_RAM_UPSET, FAULT_TMR_UPSET} ? upset_site_path[site] :
            $sformatf("port %0d", port);
        $display("random_faults: %s at cycle %0d on %s", order[i].name(), cycle, where);
        case (order[i])
          FAULT_LINK_DOWN: fault_link_down(port);
          FAULT_HOT_RESET: fault_hot_reset(port);
          FAULT_LINK_DISABLE: fault_link_disable(port);
          FAULT_CONTAIN: fault_contain(port);
          FAULT_RAM_UPSET: fault_ram_upset(site);
          default: fault_tmr_upset(site);
        endcase
      end

      repeat ($urandom_range(200, 2000)) @(tick);
      traffic_on = 1'b0;
      while (!traffic_done) @(tick);
      wait_idle(100000);
      $display("random_faults: %0d faults, %0d traffic rounds", order.size(), traffic_rounds);
    endtask
  endclass

endpackage
