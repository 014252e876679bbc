package wk_rc_util_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;

  // block reset, link bring-up, enumeration and the end-of-test checks
  class wk_rc_util;
    // error classes a test leaves free in the end-of-test ERR_STATUS check, by port
    static logic [NUM_ERR-1:0] free_errors[NUM_ROOT_PORTS];

    // host bridge drops that each port's discard counters left out at its last check
    static int bridge_shortfall_seen[NUM_ROOT_PORTS];

    // ports whose physical layer a test lets pass its hold bound and lose packets
    static bit hold_loss_expected[NUM_ROOT_PORTS];

    static task reset_block(int cycles = 16);
      foreach (free_errors[p]) free_errors[p] = ERR_CORRECTABLE_MASK;
      foreach (bridge_shortfall_seen[p]) bridge_shortfall_seen[p] = 0;
      reset_request = 1'b1;
      repeat (cycles) @(tick);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        ep[p].reset();
        lp[p].tx_q.delete();
        lp[p].rx_q.delete();
      end
      reset_request = 1'b0;
      @(tick);
    endtask

    static task wait_links(logic [NUM_ROOT_PORTS-1:0] ports = '1, int limit = 20000);
      longint unsigned start = cycle;
      forever begin
        bit all_up = 1'b1;
        for (int p = 0; p < NUM_ROOT_PORTS; p++) if (ports[p] && !lp[p].dl_active) all_up = 1'b0;
        if (all_up) break;
        if (cycle - start > longint'(limit)) begin
          error($sformatf("links %b did not reach DL_Active within %0d cycles", ports, limit));
          break;
        end
        @(tick);
      end
    endtask

    // new partner credits take effect at the next flow-control initialization
    static task retrain_partner(int port);
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
    endtask

    // requests the endpoint sends in the first cycle its link is back in DL_Active
    static task queue_first_access(int port, int seed);
      bytes_t data = pattern(32, seed);
      ep[port].mem_write(host_addr(port, 'h7000), data);
      void'(ep[port].mem_read(host_addr(port, 'h7000), 32));
      ep[port].mem_write(bar0((port + 1) % NUM_ROOT_PORTS, 'h7000 + 64 * port), data);
    endtask

    // a cpu read in the first cycle the partner is back in DL_Active, which the block may still
    // answer as blocked because its own DL_Active follows a few cycles later
    static task first_cpu_access(int port);
      while (!lp[port].dl_active) @(tick);
      void'(cpu.start_read(bar0(port, 'h7800), 1, 4, 2'd1, 100 + port));
    endtask

    static task setup(int mps_code = 0);
      reset_block();
      wait_links();
      cpu.enumerate(mps_code, 1'b1, 1'b0);
      cpu.enable_devices();
    endtask

    static function bit models_idle();
      if (ref_model.pending_count() != 0) return 1'b0;
      if (cpu.aw_q.size() != 0 || cpu.ar_q.size() != 0 || cpu.w_q.size() != 0) return 1'b0;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        // a partner whose link is held down keeps what it queued for the link's return
        if (!lp[p].phy_up && (!lp[p].train || link_disable_seen[p])) continue;
        if (lp[p].tx_q.size() != 0 || ep[p].issue_q.size() != 0 || ep[p].late_q.size() != 0)
          return 1'b0;
        if (lp[p].phy_up && ep[p].outstanding_count() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // wait until nothing is in flight anywhere, then a little longer
    static task wait_idle(int limit = 50000, bit report = 1'b1);
      longint unsigned start = cycle;
      int quiet = 0;
      while (quiet < 64) begin
        if (models_idle()) quiet++;
        else quiet = 0;
        if (cycle - start > longint'(limit)) begin
          if (report) begin
            error($sformatf(
                  "traffic did not drain within %0d cycles (%0d pending)",
                  limit,
                  ref_model.pending_count()
                  ));
            dump_state();
          end
          break;
        end
        @(tick);
      end
    endtask

    static function bytes_t pattern(int count, int seed);
      bytes_t bytes;
      for (int i = 0; i < count; i++)
      bytes.push_back(8'((seed * 131 + i * 7 + (i >> 8)) ^ (seed >> 3)));
      return bytes;
    endfunction

    // a write of a few bytes and its read back through the cpu
    static task cpu_round_trip(int port, int offset, int count, int seed);
      bytes_t data = pattern(count, seed);
      bytes_t back;
      logic [1:0] resp;
      cpu.write_bytes(bar0(port, offset), data, port, resp);
      cpu.read_bytes(bar0(port, offset), count, port, back, resp);
      if (resp != 2'b00 || bytes_diff(back, data) != "")
        error($sformatf(
              "port %0d round trip at %h: resp %0d %s", port, offset, resp, bytes_diff(back, data)
              ));
    endtask

    static function string bytes_diff(const ref bytes_t seen, const ref bytes_t want);
      if (seen.size() != want.size())
        return $sformatf("%0d bytes, expected %0d", seen.size(), want.size());
      foreach (want[i])
      if (seen[i] != want[i]) return $sformatf("byte %0d is %h, expected %h", i, seen[i], want[i]);
      return "";
    endfunction

    // memory addresses behind each port, from enumeration
    static function logic [63:0] bar0(int port, int offset = 0);
      return cpu.ep_bar0[port] + 64'(offset);
    endfunction

    static function logic [63:0] bar2(int port, int offset = 0);
      return cpu.ep_bar2[port] + 64'(offset);
    endfunction

    static function logic [63:0] host_addr(int port, int offset = 0);
      return 64'h0000_0001_0000_0000 + 64'(port) * 64'h10_0000 + 64'(offset);
    endfunction

    // registers of a root port's vendor capability
    static task read_port_reg(int port, int offset, output logic [31:0] value);
      cpu.port_read(port, offset, value);
    endtask

    static task check_error_status(int port, logic [NUM_ERR-1:0] allowed = '0);
      logic [31:0] status;
      logic [NUM_ERR-1:0] expected = ref_model.errors_seen[port];
      read_port_reg(port, 'h108, status);
      if ((status[NUM_ERR-1:0] & ~allowed) != (expected & ~allowed))
        error($sformatf(
              "port %0d ERR_STATUS %h, expected %h (free bits %h)", port, status, expected, allowed
              ));
    endtask

    // a host request whose tag ended in the host input is dropped and counted only when its cell
    // crosses, which waits for the output's credits, so HOST_DISCARDS is read until it reaches
    // at least the given count or the limit passes
    static task read_host_discards(int at_least, int limit, output logic [31:0] value);
      longint unsigned start = cycle;
      forever begin
        cpu.reg_read('h090, value);
        if (int'(value) >= at_least || cycle - start > longint'(limit)) break;
        repeat (16) @(tick);
      end
    endtask

    // containment and release through the vendor capability
    static task set_port_msi(int port, logic [63:0] addr, logic [15:0] data);
      logic [31:0] control;
      cpu.port_write(port, 'h04C, addr[31:0]);
      cpu.port_write(port, 'h050, addr[63:32]);
      cpu.port_write(port, 'h054, {16'h0, data});
      cpu.port_read(port, 'h048, control);
      cpu.port_write(port, 'h048, control | 32'h0001_0000);
    endtask

    static task wait_contained(int port, logic [4:0] reason, int limit = 8000);
      logic [31:0] status;
      longint unsigned start = cycle;
      forever begin
        cpu.port_read(port, 'h11C, status);
        if (status[0] && !status[1]) break;
        if (cycle - start > longint'(limit)) begin
          error($sformatf("port %0d containment did not end, CONTAIN_STATUS %h", port, status));
          return;
        end
      end
      if (status[12:8] != reason || status[6:4] != CONTAIN_HELD || !status[16])
        error($sformatf(
              "port %0d CONTAIN_STATUS %h, expected reason %h held and link disabled",
              port,
              status,
              reason
              ));
      if (!link_disable_seen[port])
        error($sformatf("port %0d contained with link_disable low", port));
    endtask

    static task release_port(int port);
      cpu.port_write(port, 'h11C, 32'h1);
      repeat (8) @(tick);
      if (link_disable_seen[port])
        error($sformatf("port %0d link_disable stays high after release", port));
      wait_links(NUM_ROOT_PORTS'(1) << port);
    endtask

    // What the port's counters leave out of the drops that the host bridge may have made must
    // show in HOST_STALE. That count also holds stale AXI responses and other ports' drops, so
    // only its lower bound is checked. A tlp that left for the link and never reached the
    // partner is counted in DISCARD_REPLAY, and one with a double-bit error in
    // DISCARD_UNCORRECTABLE, and the model cannot tell which held tlp that was, so the class
    // counters together may fall short of the certain drops by that many.
    static task check_discards(int port);
      logic [31:0] value[3];
      logic [31:0] replay;
      logic [31:0] uncorrectable;
      logic [31:0] stale;
      int bridge_shortfall = 0;
      int class_shortfall = 0;
      int replay_low;
      int replay_high;
      int unaccepted;
      int elsewhere;
      longint unsigned read_start;
      ref_model.count_discards();
      while (ref_model.replay[port].closing) @(tick);
      read_start = cycle;
      for (int c = 0; c < 3; c++) read_port_reg(port, 'h134 + 4 * c, value[c]);
      read_port_reg(port, 'h140, replay);
      read_port_reg(port, 'h144, uncorrectable);
      cpu.reg_read('h0B0, stale);
      while (ref_model.replay[port].closing) @(tick);
      ref_model.replay_bounds(port, read_start, cycle, replay_low, replay_high, unaccepted);
      elsewhere = unaccepted + int'(uncorrectable);
      if (int'(replay) < replay_low || int'(replay) > replay_high)
        error($sformatf(
              "port %0d DISCARD_REPLAY is %0d, expected %0d to %0d",
              port,
              replay,
              replay_low,
              replay_high
              ));
      else if (verbose > 0)
        $display(
            "port %0d DISCARD_REPLAY %0d, expected %0d to %0d",
            port,
            replay,
            replay_low,
            replay_high
        );
      for (int c = 0; c < 3; c++) begin
        int low = ref_model.dropped_certain[port][c];
        if (low > int'(value[c])) class_shortfall += low - int'(value[c]);
      end
      for (int c = 0; c < 3; c++) begin
        int low = ref_model.dropped_certain[port][c];
        int high = low + ref_model.dropped_maybe[port][c];
        bit wrong = int'(value[c]) > high || (int'(value[c]) < low && class_shortfall > elsewhere);
        if (low + ref_model.dropped_bridge[port][c] > int'(value[c]))
          bridge_shortfall += low + ref_model.dropped_bridge[port][c] - int'(value[c]);
        if (wrong)
          error($sformatf(
                "port %0d discard counter %0d is %0d, expected %0d to %0d",
                port,
                c,
                value[c],
                low,
                high
                ));
        if (wrong || verbose > 0) begin
          $display("port %0d discard counter %0d reads %0d, DISCARD_REPLAY %0d, HOST_STALE %0d",
                   port, c, value[c], replay, stale);
          ref_model.show_discards(port, c);
        end
        if (wrong) begin
          logic [31:0] discards;
          cpu.reg_read('h090, discards);
          $display("HOST_DISCARDS %0d, the model has %0d to %0d", discards,
                   ref_model.host_discards_min, ref_model.host_discards_max);
        end
      end
      bridge_shortfall = bridge_shortfall > elsewhere ? bridge_shortfall - elsewhere : 0;
      bridge_shortfall_seen[port] = bridge_shortfall;
      if (int'(stale) < bridge_shortfall)
        error($sformatf(
              "port %0d: HOST_STALE is %0d, below the %0d drops its discard counters leave out",
              port,
              stale,
              bridge_shortfall
              ));
    endtask

    // HOST_STALE holds the stale responses of every closure since the block reset, the reads and
    // completions the bridge dropped for its ports, which are at least what the discard counters
    // of the ports left out and at most what the model could not place elsewhere
    static task check_host_stale();
      logic [31:0] stale;
      int low;
      int high;
      ref_model.count_discards();
      ref_model.count_stale();
      low  = ref_model.stale_low;
      high = ref_model.stale_high + ref_model.bridge_max;
      foreach (bridge_shortfall_seen[p]) low += bridge_shortfall_seen[p];
      cpu.reg_read('h0B0, stale);
      if (int'(stale) < low || int'(stale) > high)
        error($sformatf("HOST_STALE is %0d, expected %0d to %0d", stale, low, high));
      else if (verbose > 0) $display("HOST_STALE %0d, expected %0d to %0d", stale, low, high);

    endtask

    // mixed traffic from every source, so that resets and faults find work in flight
    static task start_traffic(int seed, int rounds, bit with_reads = 1'b1);
      for (int round = 0; round < rounds; round++) begin
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          int peer = (p + 1 + (seed + round) % (NUM_ROOT_PORTS - 1)) % NUM_ROOT_PORTS;
          bytes_t data = pattern(16 + 16 * ((seed + round + p) % 8), seed * 64 + round * 8 + p);
          ep[p].mem_write(bar0(peer, 'h4000 + 'h100 * round + 4 * p), data);
          ep[p].mem_write(host_addr(p, 'h400 * round), data);
          if (with_reads) begin
            void'(ep[p].mem_read(host_addr(p, 'h400 * round), data.size()));
            void'(ep[p].mem_read(bar0(peer, 'h4000 + 'h100 * round + 4 * p), data.size()));
          end
        end
      end
    endtask

    // what is still in flight, for a test that hangs
    static function void dump_state();
      $display("state at cycle %0d", cycle);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
      $display(
          "port %0d: phy %0d dl %0d sent %0d replayed %0d received %0d naks in %0d out %0d tx_q %0d issue %0d outstanding %0d",
          p,
          lp[p].phy_up,
          lp[p].dl_active,
          lp[p].tlps_sent,
          lp[p].tlps_replayed,
          lp[p].tlps_received,
          lp[p].naks_received,
          lp[p].naks_sent,
          lp[p].tx_q.size(),
          ep[p].issue_q.size(),
          ep[p].outstanding_count()
      );
      $display("cpu: aw %0d w %0d ar %0d", cpu.aw_q.size(), cpu.w_q.size(), cpu.ar_q.size());
      for (int id = 0; id < CPU_IDS; id++) begin
        if (cpu.write_out[id].size() != 0)
          $display(
              "cpu write id %0d waits: %s since %0d",
              id,
              cpu.write_out[id][0].sprint(),
              cpu.write_out[id][0].t_addr
          );
        if (cpu.read_out[id].size() != 0)
          $display(
              "cpu read id %0d waits: %s since %0d, %0d beats",
              id,
              cpu.read_out[id][0].sprint(),
              cpu.read_out[id][0].t_addr,
              cpu.read_out[id][0].data.size()
          );
      end
      $display("memory: %0d writes, %0d reads done", mem.writes_done, mem.reads_done);
      ref_model.dump_pending(8);
    endfunction

    static task finish_test();
      wait_idle(20000);
      ref_model.final_check();

      // losses past the hold bound of a physical layer
      foreach (lp[p])
        if (lp[p].rx_overflows != 0 && !hold_loss_expected[p])
          error($sformatf(
                "port %0d: the physical layer's hold passed its bound %0d times, losing %0d tlps and %0d dllps",
                p,
                lp[p].rx_overflows,
                lp[p].rx_lost_tlps,
                lp[p].rx_lost_dllps
                ));

      // discard counters and error status of every port, for a test that has passed so far
      if (errors == 0)
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          check_discards(p);
          check_error_status(p, free_errors[p]);
        end
      if (errors == 0) check_host_stale();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (ep[p].unexpected_cpl != 0)
          error($sformatf("endpoint %0d got %0d unexpected completions", p, ep[p].unexpected_cpl));
        if (ep[p].stale_cpl != ref_model.stale_completions[p])
          error($sformatf(
                "endpoint %0d took %0d stale completions, the model expects %0d",
                p,
                ep[p].stale_cpl,
                ref_model.stale_completions[p]
                ));
      end
      if (cpu.accepted_in_reset != 0) error("the axi subordinate was active during reset");
      $display("%0d cycles, %0d tlps delivered, %0d host responses checked", cycle,
               ref_model.delivered, ref_model.host_checked);
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else $fatal(1, "TEST FAILED with %0d errors", errors);
    endtask
  endclass

endpackage
