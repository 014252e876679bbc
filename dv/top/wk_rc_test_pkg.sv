package wk_rc_test_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;
  import wk_rc_host_stress_pkg::*;
  import wk_rc_host_case_pkg::*;
  import wk_rc_reset_pkg::*;
  import wk_rc_link_case_pkg::*;
  import wk_rc_split_case_pkg::*;
  import wk_rc_hold_case_pkg::*;
  import wk_scrub_mon_pkg::*;

  // gen3 x4 link rate in bytes per core cycle
  localparam real LINK_BYTES_PER_CYCLE = 10.256;

  // cycles for the cpu to see a containment end through its CONTAIN_STATUS reads, and for the
  // writes that wait for credits to reach the head of their queue
  localparam int CONTAIN_POLL_SLACK = 400;

  // top-level tests, one per simulation, selected by name
  class wk_rc_test extends wk_rc_corner;
    // nothing is accepted in reset, and an access presented in the first cycle after it is served
    static task test_reset_first_access();
      wk_axi_txn read;
      wk_axi_txn write;
      logic [127:0] data[$];
      logic [15:0] strb[$];
      logic [31:0] value;
      longint unsigned released;

      reset_request = 1'b1;
      repeat (40) @(tick);
      reset_request = 1'b0;
      @(tick);
      released = cycle;
      read = cpu.start_read(REG_BASE + 64'h000, 0, 2, 2'd1, 3);
      data.push_back({64'h0, 32'h0000_1234, 32'h0});
      strb.push_back(16'h00F0);
      write = cpu.start_write(REG_BASE + 64'h014, 0, 2, 2'd1, 5, data, strb);
      cpu.wait_txn(read);
      cpu.wait_txn(write);
      if (read.t_addr - released > 64'(INIT_CYCLES + 16))
        error($sformatf("first read accepted %0d cycles after reset", read.t_addr - released));
      if (read.data.size() == 0 || read.data[0][31:0] != 32'h574B_0001)
        error("BLK_ID did not read 574B0001h after reset");
      cpu.reg_read('h014, value);
      if (value != 32'h0000_1234)
        error($sformatf("CPL_TIMEOUT read %h after writing 1234h", value));

      // a second reset with a read in flight, then the same again
      read = cpu.start_read(ECAM_BASE + 64'h8000, 0, 2, 2'd1, 1);
      repeat (2) @(tick);
      reset_request = 1'b1;
      repeat (5) @(tick);
      reset_request = 1'b0;
      @(tick);
      released = cycle;
      read = cpu.start_read(REG_BASE + 64'h014, 0, 2, 2'd1, 3);
      cpu.wait_txn(read);
      if (read.data[0][31:0] != 32'h0000_C350) error("CPL_TIMEOUT not back at its reset value");
      if (read.t_addr - released > 64'(INIT_CYCLES + 16))
        error($sformatf("read accepted %0d cycles after the second reset", read.t_addr - released));
      cpu.port_read(0, 'h000, value);
      if (value != {PORT_DEVICE_ID, VENDOR_ID}) error($sformatf("port 0 id %h", value));
    endtask

    // one port set up by hand, one memory write and read, one configuration read behind it
    static task test_smoke();
      logic [31:0] value;
      logic [1:0] resp;
      bytes_t data = pattern(32, 1);
      bytes_t back;
      reset_block();
      wait_links();
      cpu.reg_write('h010, 32'd3);
      cpu.reg_write('h014, 32'd2000);
      cpu.port_write(0, 'h018, 32'h0001_0100);
      cpu.port_write(0, 'h020, 32'h8000_8000);
      cpu.port_write(0, 'h004, 32'h0000_0006);
      cpu.cfg_write(8'd1, 5'd0, 3'd0, 'h010, 4, 32'h8000_0000, resp);
      cpu.cfg_write(8'd1, 5'd0, 3'd0, 'h004, 4, 32'h0000_0006, resp);
      cpu.cfg_read(8'd1, 5'd0, 3'd0, 'h000, 4, value);
      if (value != {16'h0100, 16'h1AB4}) error($sformatf("endpoint 0 id %h", value));
      cpu.write_bytes(64'h8000_0100, data, 1, resp);
      cpu.read_bytes(64'h8000_0100, 32, 2, back, resp);
      if (resp != 2'b00 || bytes_diff(back, data) != "")
        error($sformatf("round trip resp %0d %s", resp, bytes_diff(back, data)));

      // a dma write and read, and a peer read, from the endpoint behind port 1
      cpu.port_write(1, 'h018, 32'h0002_0200);
      cpu.port_write(1, 'h004, 32'h0000_0006);
      cpu.cfg_write(8'd2, 5'd0, 3'd0, 'h004, 4, 32'h0000_0006, resp);
      ep[1].mem_write(host_addr(1, 'h40), data);
      begin
        wk_ep_req dma = ep[1].mem_read(host_addr(1, 'h40), 32);
        wk_ep_req peer = ep[1].mem_read(64'h8000_0100, 32);
        bytes_t   seen;
        wait_idle(20000);
        seen = dma.data;
        if (!dma.done || dma.status != CPL_SC || bytes_diff(seen, data) != "")
          error($sformatf(
                "dma read: done %0d status %0d %s", dma.done, dma.status, bytes_diff(seen, data)));
        seen = peer.data;
        if (!peer.done || peer.status != CPL_SC || bytes_diff(seen, data) != "")
          error($sformatf(
                "peer read: done %0d status %0d %s", peer.done, peer.status, bytes_diff(seen, data)
                ));
      end
      for (int p = 0; p < 2; p++) check_error_status(p);
    endtask

    // the walk of cocotbext-pcie's root complex model, then the tables it leaves behind
    static task test_enumerate();
      logic [31:0] value;
      reset_block();
      wait_links();
      cpu.enumerate(0, 1'b1, 1'b1);
      cpu.enable_devices();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (!cpu.port_found[p]) error($sformatf("root port %0d not found", p));
        if (!cpu.ep_found[p]) error($sformatf("endpoint behind port %0d not found", p));
        if (cpu.sec_bus[p] != 8'(p + 1))
          error($sformatf("port %0d secondary bus %0d", p, cpu.sec_bus[p]));
        if (cpu.cap_ptrs[p].size() != 3 || cpu.cap_ptrs[p][0] != 8'h40 || cpu.cap_ptrs[p][1] != 8'h48 ||
            cpu.cap_ptrs[p][2] != 8'h60 || cpu.cap_ids[p][0] != 8'h01 || cpu.cap_ids[p][1] != 8'h05 ||
            cpu.cap_ids[p][2] != 8'h10)
          error($sformatf("port %0d capability list wrong", p));
        if (cpu.ep_device_id[p] != 16'h0100 + 16'(p))
          error($sformatf("port %0d endpoint device id %h", p, cpu.ep_device_id[p]));
      end

      // every header, capability and vendor register against the model
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        for (int offset = 0; offset < 'h0A0; offset += 4) cpu.port_read(p, offset, value);
        for (int offset = 'h100; offset < 'h150; offset += 4) cpu.port_read(p, offset, value);
        cpu.port_read(p, 'h200, value);
        cpu.port_read(p, 'hFFC, value);
      end
      for (int offset = 0; offset < 'h40; offset += 4)
        cpu.cfg_read(8'h00, 5'd0, 3'd0, offset, 4, value);
      for (int fn = 1; fn < 8; fn++) cpu.cfg_read(8'h00, 5'd1, 3'(fn), 'h000, 4, value);
      for (int dev = 9; dev < 32; dev++) cpu.cfg_read(8'h00, 5'(dev), 3'd0, 'h000, 4, value);
      for (int offset = 0; offset < 'hA0; offset += 4) begin
        cpu.reg_read(offset, value);
      end

      // each endpoint reached through its bar after enumeration
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        bytes_t data = pattern(16, p);
        bytes_t back;
        logic [1:0] resp;
        cpu.write_bytes(bar0(p, 32'h100), data, p, resp);
        cpu.read_bytes(bar0(p, 32'h100), 16, p, back, resp);
        if (bytes_diff(back, data) != "")
          error($sformatf("port %0d bar0 %s", p, bytes_diff(back, data)));
      end
    endtask

    // cpu reads and writes of each burst shape to each port
    static task test_cpu_mem();
      cpu.r_ready_pct = 70;
      cpu.b_ready_pct = 60;
      setup(0);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        int sizes[] = '{1, 3, 4, 16, 17, 64, 100, 128, 129, 256, 511, 512, 1000, 2048, 4096};
        foreach (sizes[i]) begin
          bytes_t data = pattern(sizes[i], p * 100 + i);
          bytes_t back;
          logic [1:0] resp;
          logic [63:0] addr = (i % 2 != 0) ? bar2(
              p, 32'h4000 + 64 * i + i
          ) : bar0(
              p, 32'h2000 + 64 * i + i
          );
          if (sizes[i] == 4096) addr = bar0(p, 32'h8000);
          cpu.write_bytes(addr, data, (p + i) % 16, resp);
          if (resp != 2'b00)
            error($sformatf("port %0d write of %0d bytes resp %0d", p, sizes[i], resp));
          cpu.read_bytes(addr, sizes[i], (p + 2 * i) % 16, back, resp);
          if (resp != 2'b00)
            error($sformatf("port %0d read of %0d bytes resp %0d", p, sizes[i], resp));
          if (bytes_diff(back, data) != "")
            error($sformatf(
                  "port %0d %0d bytes at %h: %s", p, sizes[i], addr, bytes_diff(back, data)));
        end
      end

      // many ids in flight at once, with holes in the strobes
      for (int round = 0; round < 4; round++) begin
        wk_axi_txn txns[$];
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          logic [127:0] data[$];
          logic [ 15:0] strb[$];
          for (int beat = 0; beat < 4; beat++) begin
            data.push_back({4{32'(p * 1000 + round * 10 + beat)}});
            strb.push_back(beat == 1 ? 16'hF0F0 : 16'hFFFF);
          end
          txns.push_back(cpu.start_write(
                         bar0(p, 32'hC000 + 64 * round), 3, 4, 2'd1, p + 8 * round, data, strb));
          txns.push_back(cpu.start_read(bar0(p, 32'hC000 + 64 * round), 3, 4, 2'd1, 40 + p));
        end
        foreach (txns[i]) cpu.wait_txn(txns[i]);
      end
      wait_idle();
    endtask

    // configuration requests through the ecam window
    static task test_cpu_cfg();
      logic [31:0] value;
      logic [ 1:0] resp;
      setup(0);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        logic [7:0] bus = cpu.sec_bus[p];
        cpu.cfg_read(bus, 5'd0, 3'd0, 'h000, 4, value);
        if (value != {16'h0100 + 16'(p), 16'h1AB4})
          error($sformatf("endpoint %0d id %h", p, value));
        cpu.cfg_read(bus, 5'd0, 3'd0, 'h00E, 1, value);
        cpu.cfg_read(bus, 5'd0, 3'd0, 'h042, 2, value);
        cpu.cfg_write(bus, 5'd0, 3'd0, 'h048, 4, 32'h0000_2050, resp);
        if (resp != 2'b00) error($sformatf("endpoint %0d config write resp %0d", p, resp));
        cpu.cfg_read(bus, 5'd0, 3'd0, 'h048, 4, value);
        if (value[15:0] != 16'h2050) error($sformatf("endpoint %0d device control %h", p, value));
        cpu.cfg_read(bus, 5'(p + 1), 3'd0, 'h000, 4, value);
        if (value != 32'hFFFF_FFFF)
          error($sformatf("bus %0d device %0d read %h", bus, p + 1, value));
        cpu.cfg_write(bus, 5'(p + 1), 3'd0, 'h004, 4, 32'h6, resp);
        if (resp != 2'b10)
          error($sformatf("write to absent device on bus %0d gave resp %0d", bus, resp));
      end
      cpu.cfg_read(8'd200, 5'd0, 3'd0, 'h000, 4, value);
      if (value != 32'hFFFF_FFFF) error($sformatf("unclaimed bus read %h", value));
      cpu.cfg_write(8'd200, 5'd0, 3'd0, 'h004, 4, 32'h6, resp);
      if (resp != 2'b00) error($sformatf("unclaimed bus write resp %0d", resp));

      // bursts that are not one dword get slverr
      begin
        wk_axi_txn txn = cpu.start_read(ECAM_BASE + 64'h0010_8000, 1, 4, 2'd1, 2);
        cpu.wait_txn(txn);
        txn = cpu.start_read(REG_BASE, 0, 3, 2'd1, 2);
        cpu.wait_txn(txn);
      end
      wait_idle();
    endtask

    // dma writes and reads from every port, with completions cut by mps and rcb
    static task test_dma();
      mem.b_valid_pct  = 70;
      mem.r_valid_pct  = 60;
      mem.aw_ready_pct = 80;
      setup(2);
      for (int round = 0; round < 2; round++) begin
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          logic [31:0] control;
          cpu.port_read(p, 'h070, control);
          cpu.port_write(p, 'h070, (control & 32'hFFFF_FFF7) | (round != 0 ? 32'h8 : 32'h0));
        end
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          int sizes[] = '{4, 8, 60, 64, 128, 200, 256, 512};
          foreach (sizes[i]) begin
            bytes_t data = pattern(sizes[i], 7 * p + i + round);
            ep[p].mem_write(host_addr(p, 1024 * i + 4 * round), data);
          end
          foreach (sizes[i]) void'(ep[p].mem_read(host_addr(p, 1024 * i + 4 * round), sizes[i]));
          void'(ep[p].mem_read(host_addr(p, 8192 + 13), 3000));
          void'(ep[p].mem_read(host_addr(p, 16384 + 3), 1));
          void'(ep[p].mem_read(host_addr(p, 20480), 0));
        end
        wait_idle(100000);
      end

      // host memory holds what the endpoints wrote
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        bytes_t data = pattern(512, 7 * p + 7 + 1);
        for (int i = 0; i < 512; i++)
        if (mem.peek(host_addr(p, 1024 * 7 + 4 + i)) != data[i]) begin
          error($sformatf("host memory of port %0d differs at byte %0d", p, i));
          break;
        end
      end
    endtask

    // writes and reads between every pair of ports
    static task test_peer();
      setup(1);
      for (int src = 0; src < NUM_ROOT_PORTS; src++) begin
        for (int dst = 0; dst < NUM_ROOT_PORTS; dst++) begin
          bytes_t data;
          if (src == dst) continue;
          data = pattern(40 + 24 * dst, src * 8 + dst);
          ep[src].mem_write(bar0(dst, 32'h1000 + 256 * src + dst), data);
          data = pattern(300, src * 8 + dst + 64);
          ep[src].mem_write(bar2(dst, 32'h2000 + 512 * src), data);
        end
      end
      wait_idle(100000);
      for (int src = 0; src < NUM_ROOT_PORTS; src++) begin
        wk_ep_req reqs[$];
        for (int dst = 0; dst < NUM_ROOT_PORTS; dst++) begin
          if (src == dst) continue;
          reqs.push_back(ep[src].mem_read(bar0(dst, 32'h1000 + 256 * src + dst), 40 + 24 * dst));
          reqs.push_back(ep[src].mem_read(bar2(dst, 32'h2000 + 512 * src), 300));
        end
        wait_idle(100000);
        foreach (reqs[i]) begin
          int dst = i / 2 + (i / 2 >= src ? 1 : 0);
          bytes_t want = (i % 2 != 0) ? pattern(
              300, src * 8 + dst + 64
          ) : pattern(
              40 + 24 * dst, src * 8 + dst
          );
          bytes_t seen = reqs[i].data;
          if (!reqs[i].done || reqs[i].failed)
            error($sformatf("peer read %0d->%0d did not complete", src, dst));
          else if (bytes_diff(seen, want) != "")
            error($sformatf("peer read %0d->%0d: %s", src, dst, bytes_diff(seen, want)));
        end
      end
    endtask

    // one 64-byte posted write between two idle root ports
    static task test_latency();
      bytes_t data = pattern(64, 5);
      longint unsigned latency;
      setup(0);
      wait_idle();
      repeat (200) @(tick);
      lp[1].first_tx_sop_cycle = 0;
      ep[0].mem_write(bar0(1, 32'h40), data);
      wait_idle();
      latency = lp[1].first_tx_sop_cycle - lp[0].last_rx_eop_cycle;
      if (lp[1].first_tx_sop_cycle == 0) error("the write never left port 1");
      $display(
          "LATENCY %0d cycles from the last receive beat to the first transmit beat (target 48)",
          latency);
      if (lp[1].first_tx_sop_cycle != 0 && latency > 48)
        error($sformatf("idle latency %0d cycles is over the target of 48", latency));
    endtask

    // block reset with traffic everywhere, then normal work and an access in the first cycle
    static task test_reset_mid_traffic();
      wk_axi_txn read;
      setup(0);
      for (int i = 0; i < 3; i++) begin
        wk_axi_txn txns[$];
        logic [1:0] resp;
        start_traffic(i, 4);
        for (int p = 0; p < NUM_ROOT_PORTS; p++)
        void'(cpu.start_read(bar0(p, 'h100), 7, 4, 2'd1, p));
        repeat (150 + 97 * i) @(tick);
        reset_request = 1'b1;
        repeat (4) @(tick);
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          ep[p].reset();
          lp[p].tx_q.delete();
          lp[p].rx_q.delete();
        end
        reset_request = 1'b0;
        @(tick);
        read = cpu.start_read(REG_BASE + 'h014, 0, 2, 2'd1, 9);
        cpu.wait_txn(read);
        if (read.data[0][31:0] != 32'h0000_C350) error("CPL_TIMEOUT not reset by the block reset");
        wait_links();
        cpu.enumerate(0, 1'b1, 1'b0);
        cpu.enable_devices();
        start_traffic(i + 10, 2);
        wait_idle(100000);
      end
    endtask

    // a surprise link down in mid-traffic, the answers for the port, then the first access after
    static task test_link_down_mid();
      int port = 3;
      wk_axi_txn reads[$];
      wk_ep_req peer_reads[$];
      setup(0);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      ep[port].drop_requests = 1'b1;
      start_traffic(1, 6);
      for (int i = 0; i < 4; i++)
        reads.push_back(cpu.start_read(bar0(port, 'h200 * i), 3, 4, 2'd1, 20 + i));
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        if (p != port) peer_reads.push_back(ep[p].mem_read(bar0(port, 'h80 * p), 32));
      repeat (300) @(tick);
      lp[port].train = 1'b0;
      repeat (100) @(tick);
      for (int i = 0; i < 4; i++)
        reads.push_back(cpu.start_read(bar0(port, 'h40 * i), 0, 4, 2'd1, 30 + i));
      foreach (reads[i]) cpu.wait_txn(reads[i]);
      foreach (reads[i])
        if (reads[i].resp[0] != 2'b10)
          error($sformatf("read %0d to the downed port got resp %0d", i, reads[i].resp[0]));
      wait_idle(50000);
      foreach (peer_reads[i])
        if (!peer_reads[i].done || peer_reads[i].status != CPL_UR)
          error($sformatf(
                "peer read %0d toward the downed port: done %0d status %0d",
                i,
                peer_reads[i].done,
                peer_reads[i].status
                ));
      check_discards(port);
      ep[port].drop_requests = 1'b0;
      queue_first_access(port, 31);
      lp[port].train = 1'b1;
      first_cpu_access(port);
      wait_idle(50000);
      cpu_round_trip(port, 'h1000, 64, 3);
      check_error_status(port, 24'h00_003F);
    endtask

    // secondary bus reset under traffic: no surprise down, the port back after the bit clears
    static task test_hot_reset();
      int port = 2;
      logic [31:0] control;
      setup(0);
      start_traffic(2, 6);
      repeat (200) @(tick);
      cpu.port_read(port, 'h03C, control);
      cpu.port_write(port, 'h03C, control | 32'h0040_0000);
      repeat (20) @(tick);
      if (!link_disable_seen[port]) error("link_disable low while secondary bus reset is set");
      wait_idle(50000);
      check_discards(port);
      queue_first_access(port, 32);
      cpu.port_write(port, 'h03C, control & ~32'h0040_0000);
      first_cpu_access(port);
      wait_idle(50000);
      cpu_round_trip(port, 'h800, 100, 4);
      check_error_status(port, 24'h00_003F);
    endtask

    // retrain to another width under traffic, and software retrain
    static task test_retrain_width();
      logic [31:0] status;
      int retrains;
      setup(0);
      start_traffic(3, 8);
      repeat (100) @(tick);
      lp[4].width = WIDTH_X2;
      lp[4].retrain_request = 1'b1;
      lp[6].rate = RATE_GEN1;
      lp[6].width = WIDTH_X1;
      lp[6].retrain_request = 1'b1;
      wait_idle(200000);
      cpu.port_read(4, 'h070, status);
      if (status[19:16] != 4'd3 || status[25:20] != 6'd2 || !status[29])
        error($sformatf("port 4 link status %h after retraining to x2", status[31:16]));
      cpu.port_read(6, 'h070, status);
      if (status[19:16] != 4'd1 || status[25:20] != 6'd1)
        error($sformatf("port 6 link status %h after retraining to gen1 x1", status[31:16]));
      retrains = lp[5].retrains;
      cpu.port_read(5, 'h070, status);
      cpu.port_write(5, 'h070, {16'h0, status[15:0]} | 32'h20);
      repeat (50) @(tick);
      if (lp[5].retrains != retrains + 1) error("Retrain Link did not pulse link_retrain once");
      start_traffic(4, 4);
      wait_idle(200000);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) check_error_status(p, 24'h00_003F);
    endtask

    // corrupted lcrcs, dropped and duplicated dllps and nak storms from the partners
    static task test_link_faults();
      setup(0);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        lp[p].corrupt_tx = 3 + p;
        lp[p].corrupt_rx = 2;
        lp[p].drop_dllp_pct = 10;
        lp[p].dup_dllp_pct = 10;
        lp[p].nak_storm = p;
        lp[p].nullify_tx = 2;
      end
      lp[1].bad_dllp_crc = 4;
      start_traffic(5, 10);
      wait_idle(300000);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        logic [31:0] status;
        lp[p].drop_dllp_pct = 0;
        lp[p].dup_dllp_pct  = 0;
        cpu.port_read(p, 'h108, status);
        if (!status[ERR_BAD_TLP])
          error($sformatf("port %0d ERR_BAD_TLP not set after corrupted lcrcs", p));
        check_error_status(p, 24'h00_003F);
      end
      start_traffic(6, 2);
    endtask

    // completion timeout, a late completion after it, and requests held in the host input
    static task test_timeout();
      int port = 4;
      logic [31:0] value;
      logic [1:0] resp;
      wk_axi_txn read;
      setup(0);
      cpu.reg_write('h010, 32'd3);
      cpu.reg_write('h014, 32'd500);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 16;

      // no answer: slverr and all ones, configuration read all ones, write slverr
      ep[port].drop_requests = 1'b1;
      for (int i = 0; i < 4; i++) begin
        read = cpu.start_read(bar0(port, 'h100 * i), i, 4, 2'd1, i);
        cpu.wait_txn(read);
      end
      cpu.cfg_read(cpu.sec_bus[port], 5'd0, 3'd0, 'h000, 4, value);
      if (value != 32'hFFFF_FFFF) error($sformatf("timed-out configuration read gave %h", value));
      cpu.cfg_write(cpu.sec_bus[port], 5'd0, 3'd0, 'h004, 4, 32'h6, resp);
      if (resp != 2'b10) error($sformatf("timed-out configuration write gave resp %0d", resp));

      // another prescale value
      cpu.reg_write('h010, 32'd9);
      cpu.reg_write('h014, 32'd150);
      for (int i = 0; i < 2; i++) begin
        read = cpu.start_read(bar0(port, 'h80 * i), 0, 4, 2'd1, 8 + i);
        cpu.wait_txn(read);
      end
      cpu.reg_write('h010, 32'd3);
      cpu.reg_write('h014, 32'd500);

      // the same shape again, answered after the timeout
      ep[port].drop_requests = 1'b0;
      ep[port].late_cpl = 3000;
      read = cpu.start_read(bar0(port, 'h100), 1, 4, 2'd1, 1);
      cpu.wait_txn(read);
      repeat (3000) @(tick);
      ep[port].late_cpl = 0;
      read = cpu.start_read(bar0(port, 'h100), 1, 4, 2'd1, 1);
      cpu.wait_txn(read);
      if (read.resp[0] != 2'b00) error("read after the late completion failed");

      // requests held in the host input by a partner without non-posted credits
      ref_model.strict_discard = 1'b1;
      lp[port].adv_hdr[1] = 1;
      lp[port].adv_data[1] = 1;
      lp[port].hold_updates[1] = 1'b1;
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
      repeat (200) @(tick);
      for (int i = 0; i < 4; i++) void'(cpu.start_read(bar0(port, 'h40 * i), 0, 4, 2'd1, 40 + i));
      repeat (4000) @(tick);
      lp[port].hold_updates[1] = 1'b0;
      wait_idle(50000);
      ref_model.count_discards();
      read_host_discards(ref_model.host_discards_min, 2000, value);
      if (int'(value) < ref_model.host_discards_min || int'(value) > ref_model.host_discards_max)
        error($sformatf(
              "HOST_DISCARDS %0d, expected %0d to %0d",
              value,
              ref_model.host_discards_min,
              ref_model.host_discards_max
              ));
      cpu.reg_read('h094, value);
      if (value == 0) error("HOST_TIMEOUTS did not count");
      check_error_status(port, 24'h00_003F);
    endtask

    // software containment under traffic, the answers, the msi, release and the first access after
    static task test_contain_uncorr();
      int port = 5;
      logic [31:0] status;
      wk_axi_txn reads[$];
      setup(1);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      set_port_msi(port, host_addr(7, 'h800), 16'h55);
      cpu.reg_write('h084, 32'h0000_FF00);
      start_traffic(7, 8);
      for (int i = 0; i < 4; i++)
        reads.push_back(cpu.start_read(bar0(port, 'h100 * i), 15, 4, 2'd1, 60 + i));
      repeat (120) @(tick);
      ref_model.expect_block_msi(port);
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      cpu.reg_read('h080, status);
      if (!status[8+port])
        error($sformatf("INT_STATUS %h without PORT_CONTAINED of port %0d", status, port));
      if (!irq_seen) error("irq_seen low with PORT_CONTAINED enabled");
      for (int i = 0; i < 2; i++)
        reads.push_back(cpu.start_read(bar0(port, 'h40 * i), 0, 4, 2'd1, 70 + i));
      foreach (reads[i]) cpu.wait_txn(reads[i]);
      wait_idle(50000);
      check_discards(port);

      // a second trigger is ignored while the port stays contained
      cpu.port_write(port, 'h118, 32'h1);
      repeat (100) @(tick);
      cpu.port_read(port, 'h11C, status);
      if (!status[0] || status[1])
        error($sformatf("CONTAIN_STATUS %h after a second trigger", status));
      queue_first_access(port, 33);
      release_port(port);
      wait_idle(50000);
      cpu_round_trip(port, 'h3000, 48, 8);
      start_traffic(8, 2);
      cpu.reg_write('h080, 32'hFFFF_FFFF);
    endtask

    // peer reads already delivered to the port get one ur each at containment
    static task test_contain_peer_table();
      int port = 6;
      wk_ep_req reqs[$];
      setup(0);
      ep[port].drop_requests = 1'b1;
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        if (p != port)
          for (int i = 0; i < 2; i++)
            reqs.push_back(ep[p].mem_read(bar0(port, 'h100 * p + 4 * i), 8));
      begin
        longint unsigned start = cycle;
        while (ep[port].peer_reads_taken < reqs.size() && cycle - start < 1500) @(tick);
      end
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      wait_idle(50000);
      foreach (reqs[i])
        if (!reqs[i].done || reqs[i].status != CPL_UR || reqs[i].completions != 1)
          error($sformatf(
                "peer read %0d: done %0d status %0d completions %0d",
                i,
                reqs[i].done,
                reqs[i].status,
                reqs[i].completions
                ));
      ep[port].drop_requests = 1'b0;
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 9);
    endtask

    // a host read queued toward the port is answered once, a converted peer read behind posted writes completes
    static task test_contain_host_read();
      int port = 1;
      wk_axi_txn reads[$];
      wk_ep_req peer;
      setup(0);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      lp[port].adv_hdr[0] = 2;
      lp[port].adv_data[0] = 16;
      lp[port].hold_updates[0] = 1'b1;
      lp[port].adv_hdr[1] = 1;
      lp[port].adv_data[1] = 1;
      lp[port].hold_updates[1] = 1'b1;
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
      for (int i = 0; i < 6; i++) ep[3].mem_write(bar0(port, 'h40 * i), pattern(64, i));
      peer = ep[3].mem_read(bar0(port, 'h800), 16);
      for (int i = 0; i < 3; i++)
        reads.push_back(cpu.start_read(bar0(port, 'h100 * i), 0, 4, 2'd1, 80 + i));
      repeat (800) @(tick);
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      foreach (reads[i]) cpu.wait_txn(reads[i]);
      wait_idle(50000);
      if (!peer.done || peer.status != CPL_UR)
        error("the peer read behind posted writes got no ur");
      check_discards(port);
      foreach (lp[port].hold_updates[c]) lp[port].hold_updates[c] = 1'b0;
      for (int c = 0; c < 3; c++) begin
        lp[port].adv_hdr[c]  = 64;
        lp[port].adv_data[c] = 512;
      end
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 10);
    endtask

    // random traffic with ro and ido, checked for ordering on every pair
    static task test_ordering();
      setup(1);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) if (p % 2 == 0) cpu.port_write(p, 'h088, 32'h300);
      for (int round = 0; round < 30; round++) begin
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          int peer = $urandom_range(NUM_ROOT_PORTS - 1);
          int size = 4 * $urandom_range(1, 64);
          bit ro = 1'($urandom_range(1));
          bit ido = 1'($urandom_range(1));
          if (peer == p) peer = (p + 3) % NUM_ROOT_PORTS;
          case ($urandom_range(
              3
          ))
            0:
            ep[p].mem_write(bar0(peer, 'h100 * round + 'h2000), pattern(size, round * 8 + p), ro,
                            ido);
            1: ep[p].mem_write(host_addr(p, 'h100 * round), pattern(size, round * 8 + p), ro, ido);
            2:
            void'(ep[p].mem_read(bar0(peer, 'h100 * $urandom_range(30) + 'h2000), size, ro, ido));
            default: void'(ep[p].mem_read(host_addr(p, 'h100 * $urandom_range(30)), size, ro, ido));
          endcase
        end
        if (round % 5 == 0) void'(cpu.start_read(bar0(round % 8, 'h2000), 3, 4, 2'd1, round));
        repeat ($urandom_range(40)) @(tick);
      end
    endtask

    // relaxed and strict completions packed behind a posted write that waits for credits
    static task test_packed_relaxation();
      wk_ep_req strict_read;
      wk_ep_req relaxed_read;
      setup(0);
      lp[3].adv_hdr[0] = 1;
      lp[3].adv_data[0] = 8;
      lp[3].hold_updates[0] = 1'b1;
      lp[3].train = 1'b0;
      repeat (50) @(tick);
      lp[3].train = 1'b1;
      wait_links();
      ep[1].cpl_delay = 400;
      relaxed_read = ep[3].mem_read(bar0(1, 'h100), 8, 1'b1, 1'b0);
      strict_read = ep[3].mem_read(bar0(1, 'h200), 8, 1'b0, 1'b0);
      repeat (200) @(tick);
      ep[1].mem_write(bar0(3, 'h40), pattern(64, 1));
      ep[1].mem_write(bar0(3, 'h80), pattern(64, 2));
      repeat (2000) @(tick);
      lp[3].hold_updates[0] = 1'b0;
      wait_idle(50000);
      if (!relaxed_read.done || !strict_read.done) error("completions did not arrive");
      ep[1].cpl_delay = 0;
    endtask

    // mps changes with writes queued toward the port
    static task test_mps_change();
      int port = 2;
      logic [31:0] control;
      setup(2);
      lp[port].adv_hdr[0] = 4;
      lp[port].adv_data[0] = 32;
      lp[port].hold_updates[0] = 1'b1;
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        if (p != port) ep[p].mem_write(bar0(port, 'h200 * p), pattern(512, p));
      for (int i = 0; i < 4; i++) begin
        bytes_t data = pattern(512, 20 + i);
        logic [1:0] resp;
        cpu.write_bytes(bar0(port, 'h2000 + 'h200 * i), data, i, resp);
      end
      repeat (500) @(tick);
      cpu.port_read(port, 'h068, control);
      cpu.port_write(port, 'h068, control & 32'h0000_FF1F);
      repeat (100) @(tick);
      lp[port].hold_updates[0] = 1'b0;
      wait_idle(100000);
      ref_model.settle_mps();

      // back to 256, and enough traffic to show that no credit leaked
      cpu.port_write(port, 'h068, (control & 32'h0000_FF1F) | 32'h20);
      for (int round = 0; round < 20; round++)
        for (int p = 0; p < NUM_ROOT_PORTS; p++)
          if (p != port)
            ep[p].mem_write(bar0(port, 'h4000 + 'h100 * round), pattern(256, round + p));
      wait_idle(200000);
    endtask

    // a port at mps 128 whose partner grants one header and 8 data credits takes a 512-byte write
    static task test_mps_split_credits();
      int port = 4;
      int mark;
      lp[port].adv_hdr[0]  = 1;
      lp[port].adv_data[0] = 8;
      setup(2);
      cpu.port_write(port, 'h068, 32'h0000_2810);
      mark = ep[port].received.size();
      ep[0].mem_write(bar0(port, 'h1000), pattern(512, 1));
      ep[7].mem_write(bar0(port, 'h2000), pattern(512, 2));
      begin
        bytes_t data = pattern(512, 3);
        logic [1:0] resp;
        cpu.write_bytes(bar0(port, 'h3000), data, 1, resp);
      end
      wait_idle(100000);

      // each 512-byte write arrives as four 128-byte writes
      for (int base = 'h1000; base <= 'h3000; base += 'h1000) begin
        int pieces = 0;
        for (int i = mark; i < ep[port].received.size(); i++) begin
          wk_tlp tlp = ep[port].received[i];
          if (tlp.kind() != KIND_MWR || tlp.address() < bar0(
                  port, base
              ) || tlp.address() >= bar0(
                  port, base + 512
              ))
            continue;
          pieces++;
          if (tlp.length_dw() != 32)
            error($sformatf("port %0d: piece %s is not 128 bytes", port, tlp.sprint()));
        end
        if (pieces != 4)
          error($sformatf("the 512-byte write at %h arrived in %0d pieces", bar0(port, base), pieces
                ));
      end
    endtask

    // two inputs write the largest tlp to a partner that grants exactly one of them
    static task test_continuation_credits();
      int port = 3;
      setup(2);
      lp[port].adv_hdr[0] = 8;
      lp[port].adv_data[0] = 32;
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
      for (int i = 0; i < 4; i++) begin
        ep[0].mem_write(bar0(port, 'h1000 + 'h200 * i), pattern(512, i));
        ep[1].mem_write(bar0(port, 'h2000 + 'h200 * i), pattern(512, 10 + i));
      end
      wait_idle(100000);
    endtask

    // a 512-byte write completes against a stream of 64-byte writes
    static task test_claim_starvation();
      int port = 6;
      longint unsigned start;
      bytes_t long_write = pattern(512, 99);
      setup(2);
      cpu.reg_write('h018, 32'd16);
      lp[port].adv_hdr[0] = 16;
      lp[port].adv_data[0] = 32;
      lp[port].update_period = 16;
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
      for (int i = 0; i < 200; i++)
        ep[2].mem_write(bar0(port, 'h4000 + 64 * (i % 64)), pattern(64, i));
      repeat (300) @(tick);
      start = cycle;
      ep[1].mem_write(bar0(port, 'h1000), long_write);
      while (ep[port].peek(
          bar0(port, 'h1000 + 511)
      ) != long_write[511] || ep[port].peek(
          bar0(port, 'h1000)
      ) != long_write[0]) begin
        if (cycle - start > 20000) begin
          error("the 512-byte write starved behind the 64-byte stream");
          break;
        end
        @(tick);
      end
      $display("512-byte write delivered %0d cycles after it was queued", cycle - start);
      wait_idle(100000);
    endtask

    // seven ports and the cpu queue 512-byte and 64-byte writes to one port whose partner holds
    // its posted credits back: every input ends up claiming the posted class at output 2
    static task test_claim_many_inputs();
      int port = 2;
      int writes = 6;
      int claim_wait = 16;
      int return_period = 256;
      int return_window = 16;
      int sources[] = '{0, 1, 3, 4, 5, 6, 7, HOST_PORT};
      int mark;
      int claims_before;
      logic [31:0] value;
      longint unsigned start;
      longint unsigned last_seen[];
      longint unsigned worst_gap = 0;
      longint unsigned bound;
      longint unsigned last_addr[];
      int delivered[];
      bit returning = 1'b1;

      lp[port].adv_hdr[0] = 8;
      lp[port].adv_data[0] = 32;
      lp[port].update_period = return_window;
      setup(2);
      cpu.reg_write('h018, 32'(claim_wait));
      cpu.reg_read('h070, value);
      claims_before = int'(value);
      mark = ep[port].received.size();
      last_seen = new[sources.size()];
      last_addr = new[sources.size()];
      delivered = new[sources.size()];

      // the round robin of the claims serves each of the other inputs once before a head that
      // has claimed, and each claimant reserves within two credit returns, because one head
      // that has not claimed can take the credits in the cycle between two claims
      bound = 64'(4 * claim_wait + sources.size() * (2 * return_period + 256));

      start = cycle;
      foreach (sources[s]) begin
        last_seen[s] = start;
        last_addr[s] = 0;
        delivered[s] = 0;
        for (int k = 0; k < writes; k++) begin
          logic [63:0] addr = bar0(port, 'h1000 * s + 'h200 * k);
          bytes_t data = pattern(k % 2 == 0 ? 512 : 64, 16 * s + k);
          if (sources[s] == HOST_PORT) begin
            wk_axi_txn txns[$];
            cpu.start_write_bytes(addr, data, 3, txns);
          end else ep[sources[s]].mem_write(addr, data);
        end
      end

      // credits come back only in a short window of each return period
      fork
        while (returning) begin
          lp[port].hold_updates[0] = 1'b1;
          repeat (return_period - return_window) @(tick);
          lp[port].hold_updates[0] = 1'b0;
          repeat (return_window) @(tick);
        end
        begin
          int next = mark;
          int complete = 0;
          while (complete < sources.size() && cycle - start < 10 * bound) begin
            while (next < ep[port].received.size()) begin
              wk_tlp tlp = ep[port].received[next];
              int s;
              next++;
              if (tlp.kind() != KIND_MWR || tlp.address() < bar0(
                      port, 0
                  ) || tlp.address() >= bar0(
                      port, 'h1000 * sources.size()
                  ))
                continue;
              s = int'((tlp.address() - bar0(port, 0)) / 'h1000);
              if (tlp.address() <= last_addr[s] && delivered[s] != 0)
                error($sformatf(
                      "source %0d: %s arrived after a later write", sources[s], tlp.sprint()));
              if (tlp.seen - last_seen[s] > worst_gap) worst_gap = tlp.seen - last_seen[s];
              last_seen[s] = tlp.seen;
              last_addr[s] = tlp.address();
              delivered[s]++;
            end
            complete = 0;
            foreach (sources[s]) begin
              if (last_addr[s] >= bar0(port, 'h1000 * s + 'h200 * (writes - 1))) complete++;
              else if (cycle - last_seen[s] > bound) begin
                error($sformatf(
                      "source %0d waited over %0d cycles for its next write", sources[s], bound));
                last_seen[s] = cycle;
              end
            end
            @(tick);
          end
          returning = 1'b0;
        end
      join
      lp[port].hold_updates[0] = 1'b0;
      wait_idle(100000);

      // every byte of every write is in place
      foreach (sources[s])
        for (int k = 0; k < writes; k++) begin
          bytes_t data = pattern(k % 2 == 0 ? 512 : 64, 16 * s + k);
          logic [63:0] addr = bar0(port, 'h1000 * s + 'h200 * k);
          foreach (data[i])
          if (ep[port].peek(addr + 64'(i)) != data[i]) begin
            error($sformatf("source %0d write %0d: byte %0d wrong", sources[s], k, i));
            break;
          end
        end
      cpu.reg_read('h070, value);
      $display("writes delivered in %0d cycles, longest wait of a source %0d cycles (bound %0d)",
               cycle - start, worst_gap, bound);
      $display("%0d claims raised", int'(value) - claims_before);
      if (int'(value) - claims_before < 6) error("fewer than six claims were raised");
    endtask

    // a partner that stops returning posted credits is contained, other ports carry on
    static task test_credit_stall();
      int port = 7;
      int stall_limit = 200;
      setup(0);
      cpu.reg_write('h01C, 32'(stall_limit));
      lp[port].adv_hdr[0] = 4;
      lp[port].adv_data[0] = 16;
      lp[port].hold_updates[0] = 1'b1;
      lp[port].train = 1'b0;
      repeat (50) @(tick);
      lp[port].train = 1'b1;
      wait_links();
      for (int i = 0; i < 16; i++) begin
        bytes_t data = pattern(64, i);
        wk_axi_txn txns[$];
        cpu.start_write_bytes(bar0(port, 'h100 * i), data, i, txns);
      end
      ref_model.raise(port, ERR_CREDIT_STALL);

      // the head waits stall_limit timeslots of four cycles, the port stops within 8 cycles and
      // its sequence ends within 4096 cycles of the stop
      wait_contained(port, 5'(ERR_CREDIT_STALL),
                     4 * stall_limit + 8 + wk_ref::CONTAIN_SEQUENCE_CYCLES + CONTAIN_POLL_SLACK);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) if (p != port) cpu_round_trip(p, 'h600, 32, p);
      wait_idle(50000);
      check_discards(port);
      check_error_status(port, 24'h00_003F);
      lp[port].hold_updates[0] = 1'b0;
      release_port(port);
    endtask

    // the cycle a port's containment sequence is seen to end, polled through CONTAIN_STATUS
    static task poll_contained(logic [NUM_ROOT_PORTS-1:0] ports, int limit,
                               ref longint unsigned ended[NUM_ROOT_PORTS]);
      longint unsigned start = cycle;
      logic [NUM_ROOT_PORTS-1:0] waiting = ports;
      foreach (ended[p]) ended[p] = NEVER;
      while (waiting != '0) begin
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          logic [31:0] status;
          if (!waiting[p]) continue;
          cpu.port_read(p, 'h11C, status);
          if (status[0] && !status[1]) begin
            ended[p]   = cycle;
            waiting[p] = 1'b0;
            if (status[12:8] != 5'h1F || status[6:4] != CONTAIN_HELD || !status[16])
              error($sformatf("port %0d CONTAIN_STATUS %h after its sequence", p, status));
          end
        end
        if (waiting != '0 && cycle - start > longint'(limit)) begin
          error($sformatf("containment of ports %b did not end within %0d cycles", waiting, limit));
          break;
        end
      end
    endtask

    // port 1's partner takes no packet and returns no credit, with writes and a peer read
    // released at output 1, and port 2 is contained a few cycles after port 1
    static task test_contain_two_held();
      int first = 1;
      int second = 2;
      int bound = wk_ref::CONTAIN_SEQUENCE_CYCLES;
      longint unsigned ended[NUM_ROOT_PORTS];
      longint unsigned stopped[2];
      wk_axi_txn triggers[2];
      wk_axi_txn reads[$];
      wk_ep_req peer;
      int received;
      setup(2);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      lp[first].adv_hdr[0] = 4;
      lp[first].adv_data[0] = 64;
      lp[first].adv_hdr[1] = 2;
      lp[first].adv_data[1] = 2;
      foreach (lp[first].hold_updates[c]) lp[first].hold_updates[c] = 1'b1;
      lp[first].train = 1'b0;
      repeat (50) @(tick);
      lp[first].train = 1'b1;
      wait_links();
      ep[first].drop_requests = 1'b1;
      lp[first].hold_tx = 1'b1;
      received = lp[first].tlps_received;

      // writes released at output 1 and more waiting for its credits, then a peer read behind
      for (int i = 0; i < 3; i++) ep[6].mem_write(bar0(first, 'h1000 + 'h100 * i), pattern(256, i));
      for (int i = 0; i < 4; i++)
        ep[3].mem_write(bar0(first, 'h2000 + 'h100 * i), pattern(256, 8 + i));
      repeat (40) @(tick);
      peer = ep[0].mem_read(bar0(first, 'h80), 16);
      for (int i = 0; i < 2; i++)
        reads.push_back(cpu.start_read(bar0(first, 'h400 + 'h40 * i), 0, 4, 2'd1, 40 + i));

      // port 2 busy both ways
      for (int i = 0; i < 4; i++) begin
        ep[4].mem_write(bar0(second, 'h1000 + 'h200 * i), pattern(512, 16 + i));
        ep[second].mem_write(bar0(5, 'h1000 + 'h200 * i), pattern(512, 24 + i));
      end
      reads.push_back(cpu.start_read(bar0(second, 'h400), 15, 4, 2'd1, 42));
      repeat (400) @(tick);
      if (lp[first].tlps_received != received || ep[first].peer_reads_taken != 0)
        error("a tlp left on the held link before containment");

      triggers[0] = start_cfg_write(port_ecam(first, 'h118), 32'h1, 1);
      repeat (6) @(tick);
      triggers[1] = start_cfg_write(port_ecam(second, 'h118), 32'h1, 2);
      foreach (triggers[i]) cpu.wait_txn(triggers[i]);
      foreach (triggers[i]) stopped[i] = triggers[i].t_resp + 8;

      // the first ends within the bound of its stop, the second within the bound of the later of
      // its stop and the end of the first, which it may wait for
      poll_contained((NUM_ROOT_PORTS'(1) << first) | (NUM_ROOT_PORTS'(1) << second), 3 * bound,
                     ended);
      if (ended[first] != NEVER && ended[first] > stopped[0] + longint'(bound + CONTAIN_POLL_SLACK))
        error($sformatf(
              "port %0d sequence ended %0d cycles after its stop", first, ended[first] - stopped[0]
              ));
      if (ended[second] != NEVER && ended[first] != NEVER &&
          ended[second] > (ended[first] > stopped[1] ? ended[first] : stopped[1]) +
          longint'(bound + CONTAIN_POLL_SLACK))
        error(
            $sformatf(
            "port %0d sequence ended %0d cycles after its stop", second, ended[second] - stopped[1]
            ));
      $display("sequences ended %0d and %0d cycles after the stops", ended[first] - stopped[0],
               ended[second] - stopped[1]);

      foreach (reads[i]) cpu.wait_txn(reads[i]);
      wait_idle(50000);
      check_single_answer(peer, "peer read released at the held output");
      check_discards(first);
      check_discards(second);

      lp[first].hold_tx = 1'b0;
      foreach (lp[first].hold_updates[c]) lp[first].hold_updates[c] = 1'b0;
      for (int c = 0; c < 3; c++) begin
        lp[first].adv_hdr[c]  = 64;
        lp[first].adv_data[c] = 512;
      end
      ep[first].drop_requests = 1'b0;
      release_port(first);
      release_port(second);
      cpu_round_trip(first, 'h200, 16, 11);
      cpu_round_trip(second, 'h200, 16, 12);
    endtask

    // the link of port 3 goes down while a tlp from the block is part way across it, and the
    // port is contained while its link is down
    static task test_contain_link_down_egress();
      int port = 3;
      int open_cycles;
      longint unsigned start;
      wk_ep_req peer;
      wk_axi_txn read;
      setup(2);
      ref_model.timeout_bound_check = 1'b1;
      ref_model.response_slack = 200;
      ep[port].drop_requests = 1'b1;
      peer = ep[0].mem_read(bar0(port, 'h80), 16);
      while (ep[port].peer_reads_taken == 0) @(tick);
      for (int i = 0; i < 8; i++) ep[6].mem_write(bar0(port, 'h1000 + 'h200 * i), pattern(512, i));
      read = cpu.start_read(bar0(port, 'h400), 15, 4, 2'd1, 43);

      // a 512-byte write takes about 50 cycles on the link, and a packet open for 12 cycles in a
      // row can only be one of them, so the link goes down in its middle
      start = cycle;
      open_cycles = 0;
      while (open_cycles < 12) begin
        if (cycle - start > 20000) begin
          error("no write from the block reached port 3's link");
          return;
        end
        @(tick);
        open_cycles = lp[port].egress_open ? open_cycles + 1 : 0;
      end
      ref_model.head_in_link(6, port);
      lp[port].train = 1'b0;
      repeat (20) @(tick);
      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      cpu.wait_txn(read);
      if (read.resp[0] != 2'b10)
        error($sformatf("read to the contained port got resp %0d", read.resp[0]));
      wait_idle(50000);
      check_single_answer(peer, "peer read forwarded before the link went down");
      check_discards(port);
      check_error_status(port, 24'h00_003F);

      ep[port].drop_requests = 1'b0;
      lp[port].train = 1'b1;
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 13);
      start_traffic(14, 2);
    endtask

    // TLPs that the partner has taken but not acknowledged when the link goes down are each
    // counted once in DISCARD_REPLAY, and in no class counter
    static task test_replay_discard_link_down();
      int port = 4;
      int count = 60;
      int received;
      logic [31:0] replay_start;
      logic [31:0] replay_end;
      longint unsigned start;
      setup(0);
      read_port_reg(port, 'h140, replay_start);
      lp[port].hold_acks = 1'b1;
      received = lp[port].tlps_received;
      for (int i = 0; i < count; i++) ep[0].mem_write(bar0(port, 'h6000 + 4 * i), pattern(4, i));
      start = cycle;
      while (lp[port].tlps_received < received + count) begin
        if (cycle - start > 50000) begin
          error($sformatf("port %0d's partner took %0d of %0d writes", port,
                          lp[port].tlps_received - received, count));
          return;
        end
        @(tick);
      end

      // the count is final a few cycles after the link falls, long before the port reset ends
      lp[port].train = 1'b0;
      while (lp[port].phy_up) @(tick);
      repeat (wk_ref::REPLAY_COUNT_CYCLES) @(tick);
      read_port_reg(port, 'h140, replay_end);
      $display("replay_discard_link_down: DISCARD_REPLAY rose by %0d for %0d unacknowledged TLPs",
               replay_end - replay_start, count);
      if (int'(replay_end - replay_start) != count)
        error($sformatf("port %0d DISCARD_REPLAY rose by %0d, expected %0d", port,
                        replay_end - replay_start, count));
      wait_idle(50000);
      check_discards(port);
      check_error_status(port, 24'h00_003F);

      lp[port].hold_acks = 1'b0;
      lp[port].train = 1'b1;
      wait_links(NUM_ROOT_PORTS'(1) << port);
      cpu_round_trip(port, 'h200, 16, 16);
    endtask

    // the same for a containment, with the count read as soon as the sequence has ended
    static task test_replay_discard_contain();
      int port = 6;
      int count = 40;
      int received;
      logic [31:0] replay_start;
      logic [31:0] replay_end;
      longint unsigned start;
      setup(0);
      read_port_reg(port, 'h140, replay_start);
      lp[port].hold_acks = 1'b1;
      received = lp[port].tlps_received;
      for (int i = 0; i < count; i++) ep[2].mem_write(bar0(port, 'h6000 + 4 * i), pattern(4, i));
      start = cycle;
      while (lp[port].tlps_received < received + count) begin
        if (cycle - start > 50000) begin
          error($sformatf("port %0d's partner took %0d of %0d writes", port,
                          lp[port].tlps_received - received, count));
          return;
        end
        @(tick);
      end

      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      read_port_reg(port, 'h140, replay_end);
      $display("replay_discard_contain: DISCARD_REPLAY rose by %0d for %0d unacknowledged TLPs",
               replay_end - replay_start, count);
      if (int'(replay_end - replay_start) != count)
        error($sformatf("port %0d DISCARD_REPLAY rose by %0d, expected %0d", port,
                        replay_end - replay_start, count));
      wait_idle(50000);
      check_discards(port);
      check_error_status(port, 24'h00_003F);

      lp[port].hold_acks = 1'b0;
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 17);
    endtask

    // 512-byte writes toward a port at mps 128 are cut into four pieces each as they enter the
    // store, held there by a partner that takes nothing, and dropped when the port is contained,
    // and DISCARD_POSTED counts every piece
    static task test_contain_split_held();
      int port = 5;
      int writes = 0;
      int received;
      logic [31:0] posted_start;
      logic [31:0] posted_end;
      logic [1:0] resp;
      bytes_t data;
      setup(2);
      cpu.port_write(port, 'h068, 32'h0000_2810);
      lp[port].hold_tx = 1'b1;
      received = lp[port].tlps_received;
      read_port_reg(port, 'h134, posted_start);

      for (int i = 0; i < 4; i++) begin
        ep[6].mem_write(bar0(port, 'h1000 + 'h200 * i), pattern(512, 40 + i));
        writes++;
      end
      for (int i = 0; i < 2; i++) begin
        ep[1].mem_write(bar0(port, 'h3000 + 'h200 * i), pattern(512, 50 + i));
        writes++;
      end
      data = pattern(512, 60);
      cpu.write_bytes(bar0(port, 'h5000), data, 3, resp);
      writes++;
      repeat (600) @(tick);
      if (lp[port].tlps_received != received)
        error("a tlp left on the held link before containment");

      cpu.port_write(port, 'h118, 32'h1);
      wait_contained(port, 5'h1F);
      wait_idle(50000);
      read_port_reg(port, 'h134, posted_end);
      $display("contain_split_held: DISCARD_POSTED rose by %0d for %0d writes of four pieces",
               posted_end - posted_start, writes);
      if (int'(posted_end - posted_start) != 4 * writes)
        error($sformatf(
              "port %0d DISCARD_POSTED rose by %0d, expected %0d",
              port,
              posted_end - posted_start,
              4 * writes
              ));
      check_discards(port);
      check_error_status(port, 24'h00_003F);

      lp[port].hold_tx = 1'b0;
      release_port(port);
      cpu_round_trip(port, 'h200, 16, 15);
    endtask

    // ar held off while dma writes and msis reach host memory
    static task test_host_read_stall();
      int writes;
      setup(0);
      mem.hold_ar = 1'b1;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        for (int i = 0; i < 24; i++) void'(ep[p].mem_read(host_addr(p, 'h80 * i), 64));
      end
      repeat (200) @(tick);
      writes = mem.writes_done;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        for (int i = 0; i < 8; i++)
        ep[p].mem_write(host_addr(p, 'h8000 + 'h80 * i), pattern(64, p + i));
        ep[p].mem_write(host_addr(8, 4 * p), pattern(4, p));
      end
      begin
        longint unsigned start = cycle;
        while (mem.writes_done - writes < 8 * 9 && cycle - start < 3000) @(tick);
      end
      if (mem.writes_done - writes != 8 * 9)
        error($sformatf(
              "%0d of %0d dma writes and msis reached host memory while AR was held",
              mem.writes_done - writes,
              8 * 9
              ));
      mem.hold_ar = 1'b0;
      wait_idle(100000);
    endtask

    // cpu requests complete within a bound while dma read completions fill the host input
    static task test_host_arbitration();
      setup(2);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        for (int i = 0; i < 16; i++) void'(ep[p].mem_read(host_addr(p, 'h1000 * (i % 4)), 4096));
      repeat (300) @(tick);
      for (int i = 0; i < 16; i++) begin
        longint unsigned start = cycle;
        cpu_round_trip(i % NUM_ROOT_PORTS, 'h500, 16, i);
        if (cycle - start > 6000)
          error($sformatf("cpu round trip %0d took %0d cycles under dma read load", i, cycle - start
                ));
      end
      wait_idle(200000);
    endtask

    // fixed and wrap bursts, narrow beats and strobe holes
    static task test_fixed_wrap();
      wk_axi_txn txns[$];
      setup(0);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        logic [127:0] data[$];
        logic [ 15:0] strb[$];
        for (int beat = 0; beat < 4; beat++) begin
          data.push_back({4{32'(p * 16 + beat)}});
          strb.push_back(16'h0FF0 << beat);
        end
        txns.push_back(cpu.start_write(bar0(p, 'h700), 3, 4, 2'd0, p, data, strb));
        txns.push_back(cpu.start_write(bar0(p, 'h820), 3, 4, 2'd2, p, data, strb));
        for (int beat = 0; beat < 4; beat++) strb[beat] = 16'h1 << ((3 + beat) % 16);
        txns.push_back(cpu.start_write(bar0(p, 'h903), 3, 0, 2'd1, p, data, strb));
        txns.push_back(cpu.start_read(bar0(p, 'h700), 3, 4, 2'd0, 16 + p));
        txns.push_back(cpu.start_read(bar0(p, 'h820), 3, 4, 2'd2, 16 + p));
        txns.push_back(cpu.start_read(bar0(p, 'h834), 7, 2, 2'd2, 16 + p));
        txns.push_back(cpu.start_read(bar0(p, 'h903), 5, 0, 2'd1, 16 + p));
      end
      foreach (txns[i]) cpu.wait_txn(txns[i]);
    endtask

    // intx and error messages from each port
    static task test_intx_msg();
      logic [31:0] value;
      setup(0);
      for (int p = 0; p < 4; p++)
        ep[p].send_message(MSG_ASSERT_INTA + 8'(p), MSG_ROUTE_LOCAL, 16'h0);
      repeat (400) @(tick);
      ref_model.check_intx();
      for (int p = 0; p < 4; p++)
        ep[p].send_message(MSG_DEASSERT_INTA + 8'(p), MSG_ROUTE_LOCAL, 16'h0);
      ep[5].send_message(MSG_ASSERT_INTA + 8'd2, MSG_ROUTE_LOCAL, 16'h0);
      repeat (400) @(tick);
      ref_model.check_intx();
      ep[5].send_message(MSG_DEASSERT_INTA + 8'd2, MSG_ROUTE_LOCAL, 16'h0);
      ep[1].send_message(MSG_ERR_COR, MSG_ROUTE_RC, 16'h0);
      ep[2].send_message(MSG_ERR_NONFATAL, MSG_ROUTE_RC, 16'h0);
      ep[3].send_message(8'h18, MSG_ROUTE_RC, 16'h0);
      ep[3].send_message(8'h7F, MSG_ROUTE_LOCAL, 16'h0);
      ep[4].send_message(8'h55, MSG_ROUTE_LOCAL, 16'h0);
      ep[7].send_message(MSG_ERR_FATAL, MSG_ROUTE_RC, 16'h0);
      wait_contained(7, 5'(ERR_MSG_FATAL));
      repeat (400) @(tick);
      ref_model.check_intx();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) check_error_status(p);
      cpu.port_read(3, 'h148, value);
      if (value != 32'd2) error($sformatf("port 3 MSG_DROPPED %0d, expected 2", value));
      release_port(7);
    endtask

    // egress link utilization under full peer load: each port writes to the next port and to the
    // one three further on, so every egress is fed by two links, and the partners grant infinite
    // credits. A port has traffic while a tlp toward it has not finished on its link and was
    // presented whole to the block at least 48 cycles earlier.
    static function bit has_traffic(int port);
      for (int src = 0; src < NUM_ROOT_PORTS; src++)
      foreach (ref_model.pairs[src][port][k]) begin
        wk_exp entry = ref_model.pairs[src][port][k];
        if (entry.done || entry.dropped) continue;
        if (entry.tlp != null && entry.tlp.rx_done != 0 && entry.tlp.rx_done + 48 <= cycle)
          return 1'b1;
        break;
      end
      return 1'b0;
    endfunction

    // The forwarded-request table is a credit class of the output, so a cycle in which it may be
    // full is a cycle without credits. Only the ports show it: a peer read counts from the cycle
    // it leaves on the port's link to the cycle its final completion reaches the requester's link.
    static function bit has_credits(int port);
      return ref_model.forwarded[port].size() < PEER_TABLE_ENTRIES;
    endfunction

    static task measure_link_util(string label, int sizes[$], int cycles);
      longint unsigned busy_bytes[NUM_ROOT_PORTS];
      longint unsigned held_cycles[NUM_ROOT_PORTS];
      longint unsigned last_bytes[NUM_ROOT_PORTS];
      int average = 0;
      int count;
      foreach (sizes[i]) average += sizes[i];
      average /= sizes.size();
      count = int'(real'(cycles) * LINK_BYTES_PER_CYCLE / real'(average + 8)) + 64;

      // tlp sizes are whole tlps with a three-dword header, so the payload is 12 bytes less
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        for (int i = 0; i < count; i++) begin
          int target = (p + (i % 2 != 0 ? 3 : 1)) % NUM_ROOT_PORTS;
          int size = sizes[i%sizes.size()] - 12;
          ep[p].mem_write(bar0(target, 'h8000 + 'h1000 * (p % 4) + (i * 128) % 'h800), pattern(
                          size, i + p));
        end
      repeat (1000) @(tick);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        busy_bytes[p]  = 0;
        held_cycles[p] = 0;
        last_bytes[p]  = lp[p].tx_bytes;
      end
      repeat (cycles - 1000) begin
        @(tick);
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          if (has_traffic(p) && has_credits(p)) begin
            held_cycles[p]++;
            busy_bytes[p] += lp[p].tx_bytes - last_bytes[p];
          end
          last_bytes[p] = lp[p].tx_bytes;
        end
      end
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        real busy = held_cycles[p] == 0 ? 0.0 :
            real'(busy_bytes[p]) / (LINK_BYTES_PER_CYCLE * real'(held_cycles[p]));
        $display("LINK_UTIL %s port %0d: busy %0.1f%% of %0d cycles with credits and traffic (target 95%%)",
                 label, p, 100.0 * busy, held_cycles[p]);
        if (busy < 0.95)
          error($sformatf("link utilization of port %0d is %0.3f with %s", p, busy, label));
      end
      wait_idle(400000);
    endtask

    static task util_setup();
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        for (int c = 0; c < 3; c++) begin
          lp[p].adv_hdr[c]  = 0;
          lp[p].adv_data[c] = 0;
        end
      setup(2);
    endtask

    static task test_link_util();
      int sizes[] = '{16, 32, 64, 76, 128, 140, 268, 524};
      util_setup();
      foreach (sizes[i]) begin
        int one[$];
        one.push_back(sizes[i]);
        measure_link_util($sformatf("%0d-byte tlps", sizes[i]), one, 8000);
      end
    endtask

    // mixes that leave cells partly empty: alternating 76-byte and 16-byte tlps, alternating
    // 20-byte and 36-byte tlps, and 68-byte tlps, the smallest that take two cells
    static task test_link_util_mixed();
      int mix_a[$] = '{76, 16};
      int mix_b[$] = '{20, 36};
      int mix_c[$] = '{68};
      util_setup();
      measure_link_util("alternating 76 and 16-byte tlps", mix_a, 10000);
      measure_link_util("alternating 20 and 36-byte tlps", mix_b, 10000);
      measure_link_util("68-byte tlps", mix_c, 10000);
    endtask

    // every traffic kind at once with back-pressure on every channel
    static task test_random_all();
      mem.aw_ready_pct = 70;
      mem.w_ready_pct  = 80;
      mem.ar_ready_pct = 60;
      mem.b_valid_pct  = 70;
      mem.r_valid_pct  = 70;
      cpu.aw_valid_pct = 80;
      cpu.w_valid_pct  = 80;
      cpu.b_ready_pct  = 60;
      cpu.r_ready_pct  = 60;
      setup(1);
      for (int round = 0; round < 12; round++) begin
        start_traffic(round * 3, 2);
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          bytes_t data = pattern($urandom_range(1, 700), round * 8 + p);
          logic [63:0] addr = bar0(p, 'h6000 + $urandom_range(0, 'h800));
          wk_axi_txn txns[$];
          cpu.start_write_bytes(addr, data, $urandom_range(0, 15), txns);
          void'(cpu.start_read(addr, $urandom_range(0, 15), 4, 2'd1, $urandom_range(16, 31)));
        end
        repeat ($urandom_range(100, 600)) @(tick);
      end
    endtask

    // Every link and the host port kept busy: each endpoint keeps writes to a peer and to host
    // memory queued and reads of both outstanding, and the cpu keeps writes and reads going to
    // every port. Reads never touch what the writes change.
    static bit busy;
    static int busy_rounds;
    static int busy_starved[NUM_ROOT_PORTS];

    // New writes are queued only while the partner's transmit queue holds fewer TLPs than this.
    // The queue then always has a TLP for its link, and it never builds a backlog that the
    // drain at the end would have to empty.
    localparam int BUSY_QUEUE_DEPTH = 8;

    static task keep_busy(int seed);
      int round = 0;
      wk_axi_txn cpu_txns[$];
      busy_rounds = 0;
      foreach (busy_starved[p]) busy_starved[p] = 0;
      while (busy) begin
        busy_rounds++;
        for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
          int peer = (p + 1 + (seed + round + p) % (NUM_ROOT_PORTS - 1)) % NUM_ROOT_PORTS;
          int queued = lp[p].tx_q.size() + ep[p].issue_q.size();
          if (queued == 0) busy_starved[p]++;
          if (queued < BUSY_QUEUE_DEPTH) begin
            ep[p].mem_write(bar0(peer, 'h4000 + 'h400 * p + 'h40 * (round % 8)),
                            pattern(256, seed + round * 8 + p));
            ep[p].mem_write(host_addr(p, 'h400 * (round % 16)), pattern(128, seed + round + p));
          end
          if (ep[p].outstanding_count() < 6) begin
            void'(ep[p].mem_read(host_addr(p, 'h8000 + 'h100 * (round % 32)), 256));
            void'(ep[p].mem_read(bar0(peer, 'h8000 + 'h80 * (round % 32)), 128));
          end
        end
        while (cpu_txns.size() != 0 && cpu_txns[0].done) void'(cpu_txns.pop_front());
        if (cpu_txns.size() < 8) begin
          int p = round % NUM_ROOT_PORTS;
          bytes_t data = pattern(64, seed + round);
          cpu.start_write_bytes(bar0(p, 'hC000 + 'h40 * (round % 16)), data, p, cpu_txns);
          cpu_txns.push_back(cpu.start_read(bar0(p, 'hE000 + 'h40 * (round % 16)), 3, 4, 2'd1,
                                            16 + p));
        end
        round++;
        repeat (32) @(tick);
      end
    endtask

    // The scrub target under full peer-to-peer and host traffic. The testbench sees each ram's
    // scrub answers at its port and keeps, for every word, the time since its last visit. The
    // run lasts until every word has been visited twice, so every word has one whole interval,
    // and the longest interval of each kind of ram is printed. SCRUB_PASSES is also read every
    // 4096 cycles and must advance within every window of 2^20 cycles.
    static task test_scrub_pass();
      longint unsigned limit = 3 * SCRUB_TARGET;
      longint unsigned start;
      longint unsigned last_change;
      logic [31:0] passes;
      logic [31:0] value;
      int advances = 0;
      longint unsigned worst[int];
      longint unsigned acks_at_start[$];
      int rams[int];
      bit done_all = 1'b0;
      void'($value$plusargs("scrub_limit=%d", limit));
      setup(0);
      scrub_window_start();
      acks_at_start = scrub_acks;
      start = cycle;
      busy = 1'b1;
      fork
        keep_busy(17);
      join_none
      cpu.reg_read('h024, passes);
      last_change = cycle;
      while (!done_all && cycle - start < limit) begin
        repeat (4096) @(tick);
        cpu.reg_read('h024, value);
        if (value != passes) begin
          $display("SCRUB_PASSES advanced to %0d at cycle %0d, %0d cycles after the last change",
                   value, cycle, cycle - last_change);
          advances++;
          passes = value;
          last_change = cycle;
        end else if (cycle - last_change >= SCRUB_TARGET)
          error($sformatf("SCRUB_PASSES did not advance in %0d cycles under traffic",
                          cycle - last_change));
        done_all = 1'b1;
        foreach (scrub_mem_path[m])
        if (scrub_acks[m] - acks_at_start[m] < 2 * scrub_mem_words[m]) done_all = 1'b0;
      end
      busy = 1'b0;
      if (!done_all) error($sformatf("some ram was not scrubbed twice over in %0d cycles", limit));
      if (advances == 0) error("SCRUB_PASSES never advanced");

      // longest interval per kind, whole intervals and the open ones at the end
      foreach (scrub_mem_path[m]) begin
        int kind = mem_kind(scrub_mem_path[m]);
        longint unsigned interval = scrub_worst(m);
        if (!rams.exists(kind)) begin
          rams[kind]  = 0;
          worst[kind] = 0;
        end
        rams[kind]++;
        if (interval > worst[kind]) worst[kind] = interval;
      end
      foreach (worst[kind]) begin
        $display("SCRUB_INTERVAL %-15s longest %8d cycles over %2d rams, target %0d",
                 kind < 0 ? "unknown" : kind_name(kind), worst[kind], rams[kind], SCRUB_TARGET);
        if (worst[kind] > SCRUB_TARGET)
          error($sformatf("a %s word went %0d cycles unscrubbed", kind_name(kind), worst[kind]));
      end
      for (int k = 0; k <= int'(MEM_DMABUF); k++)
      if (!worst.exists(k)) error($sformatf("no ram of kind %s was measured", kind_name(k)));
      $display("scrub_pass: %0d cycles of traffic, %0d tlps delivered", cycle - start,
               ref_model.delivered);
      foreach (busy_starved[p])
      $display("scrub_pass: partner %0d had no tlp queued in %0d of %0d rounds", p,
               busy_starved[p], busy_rounds);

      // the queues of the saturated host port take a long time to drain
      wait_idle(400000);
    endtask

    // cycle budget of each test for the watchdog
    static function longint unsigned test_budget(string name);
      case (name)
        "scrub_pass": return 4_000_000;
        "ecc_single", "ecc_double", "nak_scrub_replay", "timer_upset_expiry", "upset_tmr",
            "ecc_pool_scrub_one", "scrub_dbe_once":
        return 1_000_000;
        "link_util", "link_util_mixed", "random_all", "link_faults": return 900_000;
        "reset_mid_traffic", "ordering", "dma", "peer", "cpu_read_buffer", "host_arbitration":
        return 600_000;
        "cpu_read_records", "contain_late_tag": return 900_000;
        "split_link_rate", "ur_credit_return", "reset_block_links_up": return 300_000;
        "split_stream_link_rate": return 200_000;
        "split_cpl_stream_link_rate": return 300_000;
        "hold_dllp_split_writes", "hold_cpl_split_writes", "hold_overflow_split_writes":
        return 150_000;
        "peer_cpl_blocked_requester", "peer_ur_partial", "ur_ido_enable", "split_cut_short",
            "err_fatal_32h":
        return 150_000;
        default: return 400_000;
      endcase
    endfunction

    static task run_test(string name);
      if (watchdog == 0) watchdog = test_budget(name);
      if ($test$plusargs("partner_infinite"))
        foreach (lp[p])
          for (int c = 0; c < 3; c++) begin
            lp[p].adv_hdr[c]  = 0;
            lp[p].adv_data[c] = 0;
          end
      case (name)
        "reset_first_access": test_reset_first_access();
        "smoke": test_smoke();
        "enumerate": test_enumerate();
        "cpu_mem": test_cpu_mem();
        "cpu_cfg": test_cpu_cfg();
        "dma": test_dma();
        "peer": test_peer();
        "latency": test_latency();
        "reset_mid_traffic": test_reset_mid_traffic();
        "link_down_mid": test_link_down_mid();
        "hot_reset": test_hot_reset();
        "retrain_width": test_retrain_width();
        "link_faults": test_link_faults();
        "timeout": test_timeout();
        "contain_uncorr": test_contain_uncorr();
        "contain_peer_table": test_contain_peer_table();
        "contain_host_read": test_contain_host_read();
        "ordering": test_ordering();
        "packed_relaxation": test_packed_relaxation();
        "mps_change": test_mps_change();
        "mps_split_credits": test_mps_split_credits();
        "continuation_credits": test_continuation_credits();
        "claim_starvation": test_claim_starvation();
        "claim_many_inputs": test_claim_many_inputs();
        "credit_stall": test_credit_stall();
        "host_read_stall": test_host_read_stall();
        "host_arbitration": test_host_arbitration();
        "cpu_read_buffer": test_cpu_read_ids();
        "fixed_wrap": test_fixed_wrap();
        "intx_msg": test_intx_msg();
        "link_util": test_link_util();
        "link_util_mixed": test_link_util_mixed();
        "random_all": test_random_all();
        "scrub_pass": test_scrub_pass();
        "host_r_stall": test_host_r_stall();
        "timeout_cfg_credits": test_timeout_cfg_credits();
        "timeout_departure": test_timeout_departure();
        "timeout_race": test_timeout_race();
        "host_quota": test_host_quota();
        "contain_peer_sent": test_contain_peer_sent();
        "contain_peer_released": test_contain_peer_released();
        "contain_peer_half": test_contain_peer_half();
        "contain_cpl_held": test_contain_cpl_held();
        "peer_table_full": test_peer_table_full();
        "peer_age": test_peer_age();
        "contain_cpl_race": test_contain_cpl_race();
        "contain_half_xbar": test_contain_half_xbar();
        "seq_wrap_replay": test_seq_wrap_replay();
        "nak_scrub_replay": test_nak_scrub_replay();
        "upset_tmr": test_upset_tmr();
        "timer_upset_expiry": test_timer_upset_expiry();
        "ecc_single": test_ecc_single();
        "ecc_double": test_ecc_double();
        "ecc_pool_scrub_one": test_ecc_pool_scrub_one();
        "scrub_dbe_once": test_scrub_dbe_once();
        "ecc_dma_buffer": test_ecc_dma_buffer();
        "ecc_scrub_host_queue": test_ecc_scrub_host_queue();
        "link_disable_mid": test_link_disable_mid();
        "contain_two_held": test_contain_two_held();
        "contain_link_down_egress": test_contain_link_down_egress();
        "contain_split_held": test_contain_split_held();
        "replay_discard_link_down": test_replay_discard_link_down();
        "replay_discard_contain": test_replay_discard_contain();
        "dma_read_interleave": wk_rc_host_stress::test_dma_read_interleave();
        "dma_stale_link_down": wk_rc_host_stress::test_dma_stale_link_down();
        "dma_stale_contain": wk_rc_host_stress::test_dma_stale_contain();
        "cpu_read_records": wk_rc_host_case::test_cpu_read_records();
        "cpl_digest": wk_rc_host_case::test_cpl_digest();
        "contain_late_tag": wk_rc_host_case::test_contain_late_tag();
        "init_axi_quiet": wk_rc_host_case::test_init_axi_quiet();
        "dma_read_ca_error": wk_rc_host_case::test_dma_read_ca_error();
        "init_scrub": wk_rc_reset::test_init_scrub();
        "reset_block_kept": wk_rc_reset::test_reset_block_kept();
        "reset_port_kept": wk_rc_reset::test_reset_port_kept();
        "reset_blocked_write": wk_rc_reset::test_reset_blocked_write();
        "peer_requester_reset": wk_rc_reset::test_peer_requester_reset();
        "random_faults": wk_rc_stress_pkg::wk_rc_stress::test_random_faults();
        "split_link_rate": wk_rc_link_case::test_split_link_rate();
        "split_cpl_stream_link_rate":
        wk_rc_split_cpl_case_pkg::wk_rc_split_cpl_case::test_split_cpl_stream_link_rate();
        "ur_credit_return": wk_rc_link_case::test_ur_credit_return();
        "peer_cpl_blocked_requester": wk_rc_link_case::test_peer_cpl_blocked_requester();
        "reset_block_links_up": wk_rc_link_case::test_reset_block_links_up();
        "peer_ur_partial": wk_rc_link_case::test_peer_ur_partial();
        "ur_ido_enable": wk_rc_link_case::test_ur_ido_enable();
        "split_cut_short": wk_rc_link_case::test_split_cut_short();
        "err_fatal_32h": wk_rc_link_case::test_err_fatal_32h();
        "split_stream_link_rate": wk_rc_split_case::test_split_stream_link_rate();
        "hold_dllp_split_writes": wk_rc_hold_case::test_hold_dllp_split_writes();
        "hold_cpl_split_writes": wk_rc_hold_case::test_hold_cpl_split_writes();
        "hold_overflow_split_writes": wk_rc_hold_case::test_hold_overflow_split_writes();
        default: error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

endpackage
