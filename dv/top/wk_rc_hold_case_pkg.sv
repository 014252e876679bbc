package wk_rc_hold_case_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_link_case_pkg::*;
  import wk_rc_split_case_pkg::*;

  // link data, framing included, that the physical layer may hold behind the receive stream
  localparam int HOLD_BOUND = 384;

  // link bytes of a DLLP and of a 12-byte TLP, and the stream cycles each takes
  localparam int DLLP_LINK_BYTES = 8;
  localparam int SHORT_TLP_LINK_BYTES = 20;
  localparam int SHORT_TLP_BEATS = 2;

  // The run fills the hold by the link time of its stream cycles less its link bytes. The floor
  // leaves one beat and its framing of that for the start of the run and the turn to the writes.
  localparam int HOLD_SLACK = 18;

  // the thirty writes, 140 bytes at 7Ch of successive 4 KB blocks, and their pieces at MPS 128
  localparam int WRITE_BYTES = 140;
  localparam int WRITE_STRIDE = 'h1000;
  localparam int WRITE_OFFSET = 'h7C;

  // short runs and split writes behind them, from port 7 at MPS 512 toward port 2 at MPS 128
  class wk_rc_hold_case extends wk_rc_split_case;

    // expected growth of the hold over a run, in thousandths of a byte
    static function int run_growth(int packets, int beats, int link_bytes);
      return packets * (beats * LINK_MILLIBYTES - 1000 * link_bytes);
    endfunction

    static task hold_setup();
      logic [31:0] value;

      // BAR0 of port 2's device fills its 1 MB window, so that the device keeps all 30 writes
      ep[TARGET_PORT].bar0_mask = 32'hFFF0_0000;
      setup(2);
      read_port_reg(TARGET_PORT, 'h068, value);
      cpu.port_write(TARGET_PORT, 'h068, {16'h0, value[15:0] & 16'hFF1F});
      wait_idle(20000);
      ref_model.settle_mps();
      foreach (lp[p]) if (p == SOURCE_PORT || p == TARGET_PORT) begin
        read_port_reg(p, 'h070, value);
        if (value[19:16] != 4'd3 || value[25:20] != 6'd4 || !value[29])
          error($sformatf("port %0d Link Status %h, expected Gen3 x4 in DL_Active", p,
                          value[31:16]));
      end
      check_port_clean(SOURCE_PORT, "enumeration");
      check_port_clean(TARGET_PORT, "enumeration");
      check_credits_back(SOURCE_PORT, "enumeration");

      // periodic UpdateFC once in 4096 cycles, so that nothing of the partner's own comes between
      lp[SOURCE_PORT].update_period = 4096;
      repeat (64) @(tick);
      while (lp[SOURCE_PORT].to_block.size() != 0 || lp[SOURCE_PORT].tx_busy) @(tick);
      lp[SOURCE_PORT].rx_hold_peak = 0;
    endtask

    // UpdateFC-P DLLPs that repeat the posted limit the partner has granted, that is its
    // advertised credits and those of every posted TLP it has taken since its link came up
    static function void queue_updates(int count);
      int hdr = lp[SOURCE_PORT].adv_hdr[0];
      int data = lp[SOURCE_PORT].adv_data[0];
      packet_t packet;
      foreach (ep[SOURCE_PORT].received[i]) begin
        wk_tlp tlp = ep[SOURCE_PORT].received[i];
        if (tlp.cls() != CLS_P) continue;
        hdr++;
        data += tlp.data_credits();
      end
      if (lp[SOURCE_PORT].adv_hdr[0] == 0) hdr = 0;
      if (lp[SOURCE_PORT].adv_data[0] == 0) data = 0;
      packet.bytes = dllp_packet(dllp_fc(DLLP_UPDATE_FC, 0, 8'(hdr), 12'(data)), 1'b0);
      packet.dllp = 1'b1;
      packet.nullified = 1'b0;
      packet.cut = 1'b0;
      packet.tlp = null;
      repeat (count) lp[SOURCE_PORT].to_block.push_back(packet);
    endfunction

    static function void check_hold(string what, int floor);
      int peak = lp[SOURCE_PORT].rx_hold_peak;
      $display("%s: port %0d's physical layer held up to %0.1f bytes, floor %0.1f", what,
               SOURCE_PORT, real'(peak) / 1000.0, real'(floor) / 1000.0);
      if (peak < floor)
        error($sformatf(
              "%s: port %0d's physical layer held at most %0.1f bytes, below the %0.1f bytes that the run must build",
              what,
              SOURCE_PORT,
              real'(peak) / 1000.0,
              real'(floor) / 1000.0
              ));
    endfunction

    static task test_hold_dllp_split_writes();
      int floor = run_growth(64, 1, DLLP_LINK_BYTES) - 1000 * HOLD_SLACK;
      hold_setup();
      queue_updates(64);
      split_stream(bar0(TARGET_PORT, WRITE_OFFSET), WRITE_STRIDE, WRITE_BYTES, 1,
                   '{4, TARGET_MPS, 8});
      check_hold("64 UpdateFC-P DLLPs", floor);
    endtask

    // Port 7's device answers 4-byte reads with UR completions that no requester waits for. They
    // carry the requester ID of port 2's device, so the block routes them to port 2 by its bus,
    // and tags that match no entry of port 7's forwarded-request table, so they change nothing
    // there. Port 2's device takes every one as an unexpected completion.
    static task test_hold_cpl_split_writes();
      int floor = run_growth(300, SHORT_TLP_BEATS, SHORT_TLP_LINK_BYTES) - 1000 * HOLD_SLACK;
      int mark;
      int unexpected;
      int next = 0;
      wk_tlp sent[$];
      bytes_t none;
      hold_setup();
      if (ep[TARGET_PORT].outstanding_count() != 0 || ref_model.forwarded[SOURCE_PORT].size() != 0)
        error("port 2's device has requests out before the completions");
      mark = ep[TARGET_PORT].received.size();
      unexpected = ep[TARGET_PORT].unexpected_cpl;
      for (int k = 0; k < 300; k++) begin
        wk_tlp cpl = completion(ep[SOURCE_PORT].id(), CPL_UR, 4, ep[TARGET_PORT].id(), 8'(k), 7'h0,
                                none, 1'b0, 1'b0);
        if (cpl.b.size() != 12) error($sformatf("bench: completion of %0d bytes", cpl.b.size()));
        ep[SOURCE_PORT].send_raw(cpl);
        sent.push_back(cpl);
      end
      split_stream(bar0(TARGET_PORT, WRITE_OFFSET), WRITE_STRIDE, WRITE_BYTES, 1,
                   '{4, TARGET_MPS, 8});
      check_hold("300 completions without data", floor);

      // every completion once at port 2, in the order sent, as it was sent
      for (int i = mark; i < ep[TARGET_PORT].received.size(); i++) begin
        wk_tlp tlp = ep[TARGET_PORT].received[i];
        if (tlp.kind() != KIND_CPL) continue;
        if (next >= sent.size() || tlp.b != sent[next].b) begin
          error($sformatf("completion %0d reached port %0d as %s, expected %s", next, TARGET_PORT,
                          tlp.sprint(), next < sent.size() ? sent[next].sprint() : "none"));
          break;
        end
        next++;
      end
      if (next != sent.size())
        error($sformatf("%0d of %0d completions reached port %0d", next, sent.size(),
                        TARGET_PORT));
      if (ep[TARGET_PORT].unexpected_cpl - unexpected != sent.size())
        error($sformatf("port %0d's device took %0d unexpected completions, expected %0d",
                        TARGET_PORT, ep[TARGET_PORT].unexpected_cpl - unexpected, sent.size()));
      else ep[TARGET_PORT].unexpected_cpl = unexpected;
    endtask

    // A run of 200 DLLPs would fill the hold to about 450 bytes. The write on the link when it
    // passes 384 bytes is lost, and the block must find the next one ahead of NEXT_RCV_SEQ,
    // raise ERR_BAD_TLP and Nak, so that the partner replays.
    static task test_hold_overflow_split_writes();
      int worked[] = '{4, TARGET_MPS, 8};
      int mark;
      logic [31:0] value;
      wk_tlp sent[$];
      string what = "200 UpdateFC-P DLLPs and 30 writes";
      hold_loss_expected[SOURCE_PORT] = 1'b1;
      hold_setup();
      mark = ep[TARGET_PORT].received.size();
      queue_updates(200);
      for (int k = 0; k < STREAM_WRITES; k++) begin
        bytes_t data = pattern(WRITE_BYTES, 1 + k);
        wk_tlp tlp = wk_tb_pkg::mem_write(bar0(TARGET_PORT, WRITE_STRIDE * k + WRITE_OFFSET), data,
                                          ep[SOURCE_PORT].id(), 8'h00, 1'b0, 1'b0);
        ep[SOURCE_PORT].send_raw(tlp);
        sent.push_back(tlp);
      end
      wait_idle(40000);

      // the loss itself
      check_hold(what, 1000 * HOLD_BOUND + 1);
      if (lp[SOURCE_PORT].rx_overflows == 0 || lp[SOURCE_PORT].rx_lost_tlps == 0 ||
          lp[SOURCE_PORT].retrains == 0)
        error($sformatf(
              "%s: port %0d's physical layer passed its bound %0d times, lost %0d tlps and retrained %0d times",
              what,
              SOURCE_PORT,
              lp[SOURCE_PORT].rx_overflows,
              lp[SOURCE_PORT].rx_lost_tlps,
              lp[SOURCE_PORT].retrains
              ));
      if (lp[SOURCE_PORT].naks_received == 0 || lp[SOURCE_PORT].tlps_replayed == 0)
        error($sformatf("%s: port %0d's partner got %0d Naks and replayed %0d tlps", what,
                        SOURCE_PORT, lp[SOURCE_PORT].naks_received,
                        lp[SOURCE_PORT].tlps_replayed));
      $display("%s: %0d overflows, %0d tlps and %0d dllps lost, %0d Naks, %0d tlps replayed", what,
               lp[SOURCE_PORT].rx_overflows, lp[SOURCE_PORT].rx_lost_tlps,
               lp[SOURCE_PORT].rx_lost_dllps, lp[SOURCE_PORT].naks_received,
               lp[SOURCE_PORT].tlps_replayed);

      check_stream_delivery(what, mark, sent, WRITE_BYTES, 1, worked);

      // ERR_BAD_TLP alone at port 7, with Correctable Error Detected, and nothing discarded
      read_port_reg(SOURCE_PORT, 'h108, value);
      if (value != 32'(1) << ERR_BAD_TLP)
        error($sformatf("%s: port %0d ERR_STATUS %h, expected %h", what, SOURCE_PORT, value,
                        32'(1) << ERR_BAD_TLP));
      read_port_reg(SOURCE_PORT, 'h068, value);
      if (!value[16])
        error($sformatf("%s: port %0d Device Status %h without Correctable Error Detected", what,
                        SOURCE_PORT, value[31:16]));
      cpu.port_write(SOURCE_PORT, 'h108, 32'(1) << ERR_BAD_TLP);
      check_port_clean(SOURCE_PORT, what);
      check_port_clean(TARGET_PORT, what);
      check_credits_back(SOURCE_PORT, what);
    endtask
  endclass

endpackage
