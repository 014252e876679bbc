package wk_rc_host_case_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;
  import wk_rc_host_stress_pkg::*;

  // cpu reads against the read buffer, completion digests, containment and the manager's errors
  class wk_rc_host_case extends wk_rc_corner;
    // register accesses use an ID that the read traffic leaves free, so that they queue behind
    // nothing on R
    localparam int REG_ID = 12;
    localparam int BLOCKED_ANSWER = 512;

    // CPL_PRESCALE 0 and CPL_TIMEOUT in cycles
    static task set_timeout(int cycles);
      cpu.reg_write('h010, 32'h0);
      cpu.reg_write('h014, 32'(cycles));
    endtask

    // true once every read is done, or an error naming the first one left after the limit
    static task wait_txns(const ref wk_axi_txn txns[$], input int limit, input string what,
                          output bit ok);
      longint unsigned start = cycle;
      ok = 1'b1;
      forever begin
        int left = -1;
        foreach (txns[i]) if (!txns[i].done && left < 0) left = i;
        if (left < 0) return;
        if (cycle - start > longint'(limit)) begin
          error($sformatf("%s: %s not answered within %0d cycles, AR handshake %s", what,
                          txns[left].sprint(), limit,
                          txns[left].addr_done ? $sformatf("at %0d", txns[left].t_addr) : "never"
                          ));
          dump_state();
          ok = 1'b0;
          return;
        end
        @(tick);
      end
    endtask

    static function wk_axi_txn reg_read_start();
      return cpu.start_read(REG_BASE, 0, 2, 2'd1, REG_ID);
    endfunction

    static function void check_okay(wk_axi_txn txn, string what);
      foreach (txn.resp[i])
      if (txn.resp[i] != 2'b00) begin
        error($sformatf("%s: %s beat %0d resp %0d", what, txn.sprint(), i, txn.resp[i]));
        return;
      end
    endfunction

    static function void check_slverr(wk_axi_txn txn, string what);
      if (txn.responses != 1)
        error($sformatf("%s: %s got %0d responses", what, txn.sprint(), txn.responses));
      foreach (txn.resp[i])
      if (txn.resp[i] != 2'b10 || txn.data[i] != '1) begin
        error($sformatf("%s: %s beat %0d resp %0d data %h, expected SLVERR with all ones", what,
                        txn.sprint(), i, txn.resp[i], txn.data[i]));
        return;
      end
    endfunction

    // one cpu read to a root port window: 0 FIXED, 1 INCR, 2 WRAP
    static function wk_axi_txn start_port_read(int kind, int beats, int size, int port, int slot,
                                               int lead, int id);
      logic [63:0] base = bar0(port, 'h200 * (slot % 128));
      case (kind)
        0: return cpu.start_read(base + 64'((lead << size) & 'hF), beats - 1, size, 2'd0, id);
        2: return cpu.start_read(base + 64'((lead % beats) << size), beats - 1, size, 2'd2, id);
        default: return cpu.start_read(base + 64'(lead & 'hF), beats - 1, size, 2'd1, id);
      endcase
    endfunction

    // reads of one ID accepted while an older read of that ID was still returning
    static function int count_buffered(const ref wk_axi_txn txns[$]);
      int count = 0;
      foreach (txns[i])
      for (int k = 0; k < i; k++)
      if (txns[k].id == txns[i].id && txns[k].t_addr < txns[i].t_addr &&
          txns[k].t_resp >= txns[i].t_addr) begin
        count++;
        break;
      end
      return count;
    endfunction

    // The read buffer keeps an allocation record for each buffered read. Twenty-two reads on
    // eight IDs (76 requests for 64 tags) are followed by WRAP reads of four and two beats and a
    // register read, and then by rounds of random bursts that make several hundred buffered
    // allocations, with one slow device so that old records stay while new ones are made.
    static task test_cpu_read_records();
      int fixed_beats[8] = '{16, 12, 10, 8, 6, 5, 4, 1};
      int wrap_beats[7] = '{2, 4, 8, 16, 2, 4, 8};
      int incr_beats[7] = '{1, 3, 5, 2, 7, 4, 6};
      int requests = 0;
      int buffered = 0;
      int total = 0;
      wk_axi_txn txns[$];
      wk_axi_txn all_txns[$];
      bit ok;
      setup(0);
      cpu.cfg_id = REG_ID;
      set_timeout(3000);
      ref_model.timeout_bound_check = 1'b1;
      foreach (ep[p]) ep[p].cpl_delay = 100;

      // 22 bursts back to back
      for (int i = 0; i < 22; i++) begin
        int n = i / 3;
        case (i % 3)
          0: begin
            txns.push_back(start_port_read(0, fixed_beats[n], n % 2 ? 4 : 2, i % 8, i, i, i % 8));
            requests += fixed_beats[n];
          end
          1: begin
            txns.push_back(start_port_read(2, wrap_beats[n], 4, i % 8, i, i, i % 8));
            requests++;
          end
          default: begin
            txns.push_back(start_port_read(1, incr_beats[n], 4, i % 8, i, 3 * i, i % 8));
            requests++;
          end
        endcase
      end
      if (requests != 76) error($sformatf("the opening reads make %0d requests", requests));
      wait_txns(txns, 20000, "opening reads", ok);
      if (!ok) return;
      foreach (txns[i]) check_okay(txns[i], "opening reads");
      buffered += count_buffered(txns);
      foreach (txns[i]) all_txns.push_back(txns[i]);

      // short WRAP reads and a register read behind them
      txns.delete();
      txns.push_back(cpu.start_read(bar0(1, 'h3030), 3, 4, 2'd2, 3));
      txns.push_back(cpu.start_read(bar0(2, 'h3050), 1, 4, 2'd2, 4));
      txns.push_back(reg_read_start());
      wait_txns(txns, 3000 + 97 + 1000, "short WRAP reads", ok);
      if (!ok) return;
      foreach (txns[i]) check_okay(txns[i], "short WRAP reads");

      // random rounds
      ep[7].cpl_delay = 1500;
      for (int round = 0; round < 30; round++) begin
        txns.delete();
        for (int i = 0; i < 24; i++) begin
          int kind = $urandom_range(2);
          int beats;
          int size = 4;
          if (kind == 0) begin
            beats = $urandom_range(1, 16);
            size  = $urandom_range(4);
          end else if (kind == 2) begin
            beats = 2 << $urandom_range(3);
            size  = $urandom_range(2, 4);
          end else beats = $urandom_range(1, 16);
          txns.push_back(start_port_read(kind, beats, size, $urandom_range(7), 24 * round + i,
                                         $urandom_range(15), $urandom_range(7)));
        end
        txns.push_back(reg_read_start());
        wait_txns(txns, 20000, $sformatf("random round %0d", round), ok);
        if (!ok) return;
        foreach (txns[i]) check_okay(txns[i], $sformatf("random round %0d", round));
        buffered += count_buffered(txns);
        total += txns.size() - 1;
      end
      $display("cpu_read_records: %0d random reads, %0d reads buffered behind their ID", total,
               buffered);
      if (buffered < 4 * NUM_TAGS)
        error($sformatf("only %0d buffered reads, too few to wrap the allocation records", buffered
              ));
      foreach (ep[p]) ep[p].cpl_delay = 0;
    endtask

    // Completions that carry a digest. Each read below is answered with completions that have TD
    // set and an ECRC after the payload, and is followed by a one-beat read of another ID to the
    // same port. The first pair is 21 DW at offset 0Eh, whose completion header and data fill
    // exactly six beats, so the digest begins a seventh. The other pairs cover every length
    // modulo four. The dma writes and reads that come first have a digest on every request.
    static task test_cpl_digest();
      int port = 4;
      int leads[] = '{'h0E, 0, 4, 8, 12, 3, 1};
      wk_axi_txn txns[$];
      wk_ep_req reads[$];
      bytes_t written[$];
      bit ok;
      setup(0);
      cpu.cfg_id = REG_ID;
      set_timeout(3000);
      ref_model.timeout_bound_check = 1'b1;
      foreach (ep[p]) ep[p].digest = 1'b1;

      // dma with a digest on every request and completion from the device
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        int sizes[] = '{4, 8, 12, 16, 20, 60, 64, 100, 128};
        foreach (sizes[i]) begin
          bytes_t data = pattern(sizes[i], 11 * p + i);
          ep[p].mem_write(host_addr(p, 'h200 * i + 4 * (i % 4)), data);
          written.push_back(data);
          reads.push_back(ep[p].mem_read(host_addr(p, 'h200 * i + 4 * (i % 4)), sizes[i]));
        end
      end
      wk_rc_host_stress::wait_reads(reads, 50000, "cpl_digest");
      foreach (reads[i]) begin
        bytes_t seen = reads[i].data;
        bytes_t want = written[i];
        if (!reads[i].done || reads[i].failed)
          error($sformatf("cpl_digest: dma read %0d done %0d failed %0d", i, reads[i].done,
                          reads[i].failed));
        else if (bytes_diff(seen, want) != "")
          error($sformatf("cpl_digest: dma read %0d %s", i, bytes_diff(seen, want)));
      end
      wait_idle(50000);

      // cpu reads answered with a digest
      txns.push_back(cpu.start_read(bar0(port, 'h0E), 5, 4, 2'd1, 0));
      txns.push_back(cpu.start_read(bar0(port, 'h100), 0, 4, 2'd1, 2));
      txns.push_back(reg_read_start());
      wait_txns(txns, 3000 + 97 + 1000, "21 DW completion with a digest", ok);
      if (!ok) return;
      foreach (txns[i]) check_okay(txns[i], "21 DW completion with a digest");

      // every completion length, one pair at a time and then all pairs back to back
      for (int pass = 0; pass < 2; pass++) begin
        txns.delete();
        foreach (leads[k])
        for (int beats = 1; beats <= 5; beats++) begin
          int p = (k + beats) % NUM_ROOT_PORTS;
          int slot = 'h400 + 'h100 * (5 * k + beats);
          txns.push_back(cpu.start_read(bar0(p, slot + leads[k]), beats - 1, 4, 2'd1, (2 * k) % 8
                         ));
          txns.push_back(cpu.start_read(bar0(p, slot + 'h80), 0, 4, 2'd1, (2 * k + 1) % 8));
          if (pass == 0) begin
            txns.push_back(reg_read_start());
            wait_txns(txns, 3000 + 97 + 1000, "one completion length", ok);
            if (!ok) return;
          end
        end
        txns.push_back(cpu.start_read(bar0(port, 'h3020), 3, 4, 2'd2, 5));
        txns.push_back(cpu.start_read(bar0(port, 'h3104), 5, 2, 2'd0, 6));
        txns.push_back(reg_read_start());
        wait_txns(txns, 20000, "completions with a digest", ok);
        if (!ok) return;
        foreach (txns[i]) check_okay(txns[i], "completions with a digest");
      end
    endtask

    // CONTAIN_STATUS polled until the sequence ends, returning the cycle it was seen ended
    static task contain_ended(int port, output longint unsigned seen);
      wait_contained(port, 5'h1F);
      seen = cycle;
    endtask

    static task check_answered_by(const ref wk_axi_txn txns[$], input longint unsigned limit,
                                  input string what);
      foreach (txns[i]) begin
        if (!txns[i].done || txns[i].t_resp > limit)
          error($sformatf("%s: %s answered at %0d, after the bound %0d", what, txns[i].sprint(),
                          txns[i].done ? txns[i].t_resp : cycle, limit));
      end
    endtask

    // A device that answers after 2000 cycles holds 60 one-beat reads of port 3. A FIXED read of
    // eight 2-byte beats then takes the last four tags, and its other beats wait for tags, with a
    // one-beat read of port 3 and one of port 4 behind it, when the port is contained. Each beat
    // to port 3 not yet returned must get SLVERR with all ones within 512 cycles of the
    // sequence's end, once, while the read of port 4 is answered with data. Reads that reach the
    // contained port are answered within 512 cycles of their handshake, and ID 5 works after the
    // release. Then a one-beat read is issued at a sweep of moments from just before a TRIGGER to
    // past the end of its sequence, so that in some trials it is still in the host bridge when
    // the port is blocked, and in others it takes its tag while the sequence runs.
    static task test_contain_late_tag();
      int port = 3;
      int early = 0;
      int late = 0;
      wk_axi_txn reads[$];
      wk_axi_txn fixed;
      wk_axi_txn other;
      wk_axi_txn last[$];
      longint unsigned ended;
      bytes_t data = pattern(32, 5);
      bytes_t back;
      logic [1:0] resp;
      setup(0);
      cpu.cfg_id = REG_ID;
      set_timeout(12000);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      ep[port].cpl_delay = 2000;

      for (int i = 0; i < 60; i++)
        reads.push_back(cpu.start_read(bar0(port, 'h10 * i), 0, 4, 2'd1, i % 4));
      fixed = cpu.start_read(bar2(port, 'h1002), 7, 1, 2'd0, 5);
      reads.push_back(fixed);
      reads.push_back(cpu.start_read(bar0(port, 'h680), 0, 4, 2'd1, 6));
      other = cpu.start_read(bar0(4, 'h680), 0, 4, 2'd1, 7);
      while (!fixed.addr_done) @(tick);
      repeat (100) @(tick);
      cpu.port_write(port, 'h118, 32'h1);
      contain_ended(port, ended);
      foreach (reads[i]) cpu.wait_txn(reads[i]);
      check_answered_by(reads, ended + BLOCKED_ANSWER + 64, "contain_late_tag");
      foreach (reads[i]) check_slverr(reads[i], "contain_late_tag");
      $display("contain_late_tag: sequence seen ended at %0d, FIXED beats at %0d to %0d", ended,
               fixed.beat_cycle[0], fixed.t_resp);
      cpu.wait_txn(other);
      check_okay(other, "contain_late_tag, port 4 read behind");

      // reads that reach the contained port
      last.push_back(cpu.start_read(bar2(port, 'h2002), 3, 1, 2'd0, 5));
      last.push_back(cpu.start_read(bar0(port, 'h6C0), 0, 4, 2'd1, 6));
      foreach (last[i]) begin
        cpu.wait_txn(last[i]);
        check_slverr(last[i], "contain_late_tag, contained");
        if (last[i].t_resp > last[i].t_addr + BLOCKED_ANSWER)
          error($sformatf("contain_late_tag: %s to the contained port answered after %0d cycles",
                          last[i].sprint(), last[i].t_resp - last[i].t_addr));
      end

      ep[port].cpl_delay = 0;
      release_port(port);
      cpu.write_bytes(bar0(port, 'h700), data, 5, resp);
      cpu.read_bytes(bar0(port, 'h700), 32, 5, back, resp);
      if (resp != 2'b00 || bytes_diff(back, data) != "")
        error($sformatf("contain_late_tag: ID 5 read after the release: resp %0d %s", resp,
                        bytes_diff(back, data)));

      // one-beat reads around the moment of the block
      ep[port].cpl_delay = 2000;
      for (int trial = 0; trial < 64; trial++) begin
        wk_axi_txn trigger;
        wk_axi_txn read;
        int offset = trial < 32 ? trial - 8 : 24 + 16 * (trial - 32);
        last.delete();
        if (offset < 0) begin
          read = cpu.start_read(bar0(port, 'h800 + 16 * trial), 0, 4, 2'd1, 6);
          repeat (-offset) @(tick);
          trigger = start_cfg_write(port_ecam(port, 'h118), 32'h1, REG_ID);
        end else begin
          trigger = start_cfg_write(port_ecam(port, 'h118), 32'h1, REG_ID);
          repeat (offset) @(tick);
          read = cpu.start_read(bar0(port, 'h800 + 16 * trial), 0, 4, 2'd1, 6);
        end
        last.push_back(read);
        contain_ended(port, ended);
        cpu.wait_txn(trigger);
        cpu.wait_txn(read);
        if (read.t_addr < ref_model.blocked_since[port]) early++;
        else late++;
        check_answered_by(last, ended + BLOCKED_ANSWER + 64,
                          $sformatf("contain_late_tag trial %0d", trial));
        check_slverr(read, $sformatf("contain_late_tag trial %0d", trial));
        release_port(port);
      end
      $display("contain_late_tag: %0d trial reads handshaken before the block, %0d after", early,
               late);
      if (early == 0 || late == 0) error("the trials did not straddle the block");
      ep[port].cpl_delay = 0;
      cpu_round_trip(port, 'h900, 16, 6);
    endtask

    // Nothing on the AXI manager may be valid or ready from the rise of rst_n until
    // initialization ends: after a reset with a register read presented at once, after resets
    // of an idle block, and after a reset with dma reads waiting on R.
    static task test_init_axi_quiet();
      wk_axi_txn read;
      int windows = init_windows;
      reset_block();
      read = reg_read_start();
      cpu.wait_txn(read);
      setup(0);
      cpu_round_trip(0, 'h100, 64, 1);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) void'(ep[p].mem_read(host_addr(p, 'h400), 256));
      wait_idle(20000);

      // dma reads held on R at the reset
      mem.hold_r = 1'b1;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) void'(ep[p].mem_read(host_addr(p, 'h800), 256));
      repeat (400) @(tick);
      mem.hold_r = 1'b0;
      reset_block();
      repeat (INIT_CYCLES) @(tick);
      setup(0);
      cpu_round_trip(1, 'h100, 64, 2);
      $display("init_axi_quiet: %0d initialization windows watched, %0d active cycles",
               init_windows - windows, init_axi_active);
      if (init_windows - windows < 4)
        error($sformatf("only %0d initialization windows were watched", init_windows - windows));
      if (init_axi_active != 0)
        error($sformatf("AXI manager active in %0d cycles of initialization, first %s",
                        init_axi_active, init_axi_first));
    endtask

    // the last completion the endpoint took for a tag
    static function wk_tlp last_completion(int port, logic [7:0] tag);
      for (int i = ep[port].received.size() - 1; i >= 0; i--)
      if (ep[port].received[i].kind() == KIND_CPL && ep[port].received[i].cpl_tag() == tag)
        return ep[port].received[i];
      return null;
    endfunction

    // One dma read of 32 bytes whose first R beat is SLVERR: a CA completion with the whole byte
    // count, and ERR_COMPLETER_ABORT recorded at the requester's port with that completion's
    // header. Done under the reset enables (recorded only), with non-fatal reporting enabled,
    // and with the class's containment enabled.
    static task ca_read(int port, int offset, string what, output wk_ep_req req,
                        output wk_tlp cpl);
      wk_ep_req reads[$];
      logic [63:0] addr = host_addr(port, offset);
      mem.add_error_range(addr & ~64'hF, (addr & ~64'hF) + 15, 2'b10);
      req = ep[port].mem_read(addr, 32);
      reads.push_back(req);
      wk_rc_host_stress::wait_reads(reads, 20000, what);
      cpl = last_completion(port, req.tlp.tag());
    endtask

    static task check_ca(int port, wk_ep_req req, wk_tlp cpl, string what);
      if (!req.done || req.status != CPL_CA || req.completions != 1)
        error($sformatf("%s: read done %0d status %0d with %0d completions, expected one CA", what,
                        req.done, req.status, req.completions));
      if (cpl == null) begin
        error($sformatf("%s: no completion reached the device", what));
        return;
      end
      if (cpl.has_data() || cpl.status() != CPL_CA || cpl.byte_count() != 32 ||
          cpl.cpl_id() != 16'h0000 || cpl.cpl_req_id() != ep[port].id() ||
          cpl.lower_addr() != req.addr[6:0])
        error($sformatf("%s: %s, expected a CA without data, byte count 32, lower address %h",
                        what, cpl.sprint(), req.addr[6:0]));
    endtask

    static task check_ca_log(int port, wk_tlp cpl, string what);
      logic [31:0] value;
      logic [31:0] status;
      read_port_reg(port, 'h108, value);
      if (!value[ERR_COMPLETER_ABORT])
        error($sformatf("%s: port %0d ERR_STATUS %h without ERR_COMPLETER_ABORT", what, port,
                        value));
      cpu.port_read(port, 'h068, status);
      if (status[19:17] != 3'b001)
        error($sformatf("%s: port %0d Device Status %h, expected Non-Fatal Error Detected alone",
                        what, port, status[31:16]));
      read_port_reg(port, 'h120, value);
      if (!value[31] || value[4:0] != 5'(ERR_COMPLETER_ABORT) || !value[8])
        error($sformatf("%s: port %0d HDR_LOG_STATUS %h, expected VALID, HAS_HEADER, class %0d",
                        what, port, value, ERR_COMPLETER_ABORT));
      if (cpl == null) return;
      for (int k = 0; k < 4; k++) begin
        logic [31:0] want = '0;
        if (k < 3) want = {cpl.b[4*k], cpl.b[4*k+1], cpl.b[4*k+2], cpl.b[4*k+3]};
        read_port_reg(port, 'h124 + 4 * k, value);
        if (value != want)
          error($sformatf("%s: port %0d HDR_LOG%0d %h, expected %h from %s", what, port, k, value,
                          want, cpl.sprint()));
      end
    endtask

    // ERR_STATUS, Device Status and the header log cleared by software
    static task clear_error_log(int port);
      logic [31:0] control;
      cpu.port_write(port, 'h108, 32'hFFFF_FFFF);
      cpu.port_write(port, 'h120, 32'h8000_0000);
      cpu.port_read(port, 'h068, control);
      cpu.port_write(port, 'h068, {16'h000F, control[15:0]});
    endtask

    static task test_dma_read_ca_error();
      int port = 2;
      wk_ep_req req;
      wk_tlp cpl;
      logic [31:0] value;
      wk_ep_req good[$];
      setup(0);

      // reset enables: recorded, not reported, no containment
      ca_read(port, 'h1000, "dma_read_ca_error", req, cpl);
      check_ca(port, req, cpl, "dma_read_ca_error");
      check_ca_log(port, cpl, "dma_read_ca_error");
      cpu.reg_read('h080, value);
      if (value[port])
        error($sformatf("INT_STATUS %h reports port %0d with its reporting disabled", value, port));
      read_port_reg(port, 'h11C, value);
      if (value[0]) error($sformatf("port %0d contained with CONTAIN_ENABLE clear", port));
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
      if (p != port) begin
        read_port_reg(p, 'h108, value);
        if ((value[NUM_ERR-1:0] & ~ERR_CORRECTABLE_MASK) != '0)
          error($sformatf("port %0d ERR_STATUS %h after port %0d's CA", p, value, port));
      end

      // non-fatal reporting through Device Control and Root Control
      clear_error_log(port);
      cpu.port_read(port, 'h068, value);
      cpu.port_write(port, 'h068, {16'h0000, value[15:0] | 16'h0002});
      cpu.port_write(port, 'h07C, 32'h0000_0002);
      cpu.reg_write('h080, 32'hFFFF_FFFF);
      ca_read(port, 'h2004, "dma_read_ca_error reported", req, cpl);
      check_ca(port, req, cpl, "dma_read_ca_error reported");
      check_ca_log(port, cpl, "dma_read_ca_error reported");
      cpu.reg_read('h080, value);
      if (!value[port])
        error($sformatf("INT_STATUS %h does not report port %0d", value, port));

      // containment on the class
      cpu.port_read(port, 'h114, value);
      cpu.port_write(port, 'h114, value | (32'h1 << ERR_COMPLETER_ABORT));
      clear_error_log(port);
      mem.add_error_range(host_addr(port, 'h3000), host_addr(port, 'h300F), 2'b10);
      void'(ep[port].mem_read(host_addr(port, 'h3000), 32));
      wait_contained(port, 5'(ERR_COMPLETER_ABORT));
      check_ca_log(port, null, "dma_read_ca_error contained");
      release_port(port);
      mem.clear_error_ranges();
      good.push_back(ep[port].mem_read(host_addr(port, 'h1000), 32));
      wk_rc_host_stress::wait_reads(good, 20000, "dma_read_ca_error");
      wk_rc_host_stress::check_read(good[0], port, 32, "dma_read_ca_error after the release");
    endtask
  endclass

endpackage
