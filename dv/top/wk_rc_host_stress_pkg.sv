package wk_rc_host_stress_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;

  // dma reads of every root port against a host memory that reorders and interleaves ids
  class wk_rc_host_stress extends wk_rc_corner;
    localparam int READ_BYTES = 4096;
    localparam int HOST_LATENCY = 300;

    static task reorder_memory(int latency, int jitter);
      mem.reorder  = 1'b1;
      mem.r_delay  = latency;
      mem.r_jitter = jitter;
    endtask

    static task wait_reads(const ref wk_ep_req reads[$], input int limit, input string what);
      longint unsigned start = cycle;
      forever begin
        bit all = 1'b1;
        foreach (reads[i]) if (reads[i] != null && !reads[i].done) all = 1'b0;
        if (all) break;
        if (cycle - start > longint'(limit)) begin
          error($sformatf("%s: reads not done within %0d cycles", what, limit));
          break;
        end
        @(tick);
      end
    endtask

    static function void check_read(wk_ep_req req, int port, int count, string what);
      if (req == null) error($sformatf("%s: port %0d read not issued", what, port));
      else if (!req.done || req.failed || req.bytes_received != count)
        error($sformatf("%s: port %0d read done %0d failed %0d with %0d of %0d bytes", what, port,
                        req.done, req.failed, req.bytes_received, count));
    endfunction

    // Eight 4 KB reads, one per root port, issued together against a host memory that answers
    // each burst a few hundred cycles after its AR, in any order between IDs, with the beats of
    // different IDs interleaved. The reference model checks that the completions of each read
    // come in address order with the data the memory returned. R's busy share is taken from the
    // first AR of the reads to their last R beat.
    static task test_dma_read_interleave();
      wk_ep_req reads[$];
      longint unsigned beats_before;
      longint unsigned window;
      int switches_before;
      setup(1);
      reorder_memory(HOST_LATENCY, HOST_LATENCY / 2);
      mem.ar_ids_max = 0;
      mem.ar_overlapped = 0;
      switches_before = mem.r_id_switches;
      beats_before = mem.r_beats;
      mem.first_ar = 0;
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
        reads.push_back(ep[p].mem_read(host_addr(p, 'h1_0000), READ_BYTES));
      wait_reads(reads, 200000, "dma_read_interleave");
      foreach (reads[p]) check_read(reads[p], p, READ_BYTES, "dma_read_interleave");

      window = mem.last_r - mem.first_ar + 1;
      $display("dma_read_interleave: %0d of %0d IDs outstanding together on AR at most, %0d ARs issued while another ID was outstanding, %0d R switches between IDs",
               mem.ar_ids_max, NUM_ROOT_PORTS, mem.ar_overlapped,
               mem.r_id_switches - switches_before);
      $display("R busy share under eight 4 KB reads at %0d cycles of memory latency: %0d beats in %0d cycles, %.1f%%",
               HOST_LATENCY, mem.r_beats - beats_before, window,
               100.0 * real'(mem.r_beats - beats_before) / real'(window));
      if (mem.ar_ids_max < 2)
        error($sformatf("AR never carried reads of two inputs outstanding together (%0d at most)",
                        mem.ar_ids_max));
      wait_idle(50000);
    endtask

    // Two dma reads of port 3 wait on R at the host memory when the port is cut off (link down,
    // or containment and release). After the link returns the endpoint sends two reads with the
    // same tags to other addresses, and only then is R let go. The stale beats come first on
    // their ID and must be consumed without a completion, and the new reads get their own data.
    static task stale_reads(bit contain);
      int port = 3;
      wk_ep_req old_reads[$];
      wk_ep_req new_reads[$];
      int tags[$];
      int seen;
      logic [31:0] stale_start;
      string what = contain ? "dma_stale_contain" : "dma_stale_link_down";
      setup(0);
      ref_model.stale_axi_reads = 1'b1;
      reorder_memory(HOST_LATENCY, 0);
      cpu.reg_read('h0B0, stale_start);
      seen = mem.reads_started.exists(16 + port) ? mem.reads_started[16+port] : 0;
      for (int i = 0; i < 2; i++) begin
        old_reads.push_back(ep[port].mem_read(host_addr(port, 'h2_0040 + 'h1000 * i), 512));
        tags.push_back(int'(old_reads[i].tlp.tag()));
      end
      while (!mem.reads_started.exists(16 + port) || mem.reads_started[16+port] < seen + 2) @(tick);
      mem.hold_r = 1'b1;

      if (contain) begin
        cpu.port_write(port, 'h118, 32'h1);
        wait_contained(port, 5'h1F);
        release_port(port);
      end else begin
        lp[port].train = 1'b0;
        repeat (300) @(tick);
        lp[port].train = 1'b1;
        wait_links(NUM_ROOT_PORTS'(1) << port);
      end
      if (ep[port].outstanding_count() != 0)
        error($sformatf("%s: endpoint still has reads outstanding after its link returned", what));

      // the same tags again, at other addresses, which the device may use at once because the
      // host never completes a read of the previous link
      foreach (tags[i]) ep[port].lost[tags[i]] = null;
      ep[port].next_tag = tags[0];
      for (int i = 0; i < 2; i++) begin
        new_reads.push_back(ep[port].mem_read(host_addr(port, 'h3_0000 + 'h1000 * i), 256));
        if (int'(new_reads[i].tlp.tag()) != tags[i])
          error($sformatf("%s: new read %0d has tag %0d, expected %0d", what, i,
                          new_reads[i].tlp.tag(), tags[i]));
      end
      repeat (HOST_LATENCY + 200) @(tick);
      mem.hold_r = 1'b0;
      wait_reads(new_reads, 20000, what);
      foreach (new_reads[i]) check_read(new_reads[i], port, 256, what);
      wait_idle(50000);
      if (ep[port].unexpected_cpl != 0)
        error($sformatf("%s: the endpoint got %0d unexpected completions", what,
                        ep[port].unexpected_cpl));
      $display("%s: %0d stale reads with %0d beats expected", what, ref_model.stale_reads[port],
               ref_model.stale_beats[port]);
      if (ref_model.stale_reads[port] != 2)
        error($sformatf("%s: %0d reads were outstanding on AXI at the cut, expected 2", what,
                        ref_model.stale_reads[port]));
      check_stale_count(port, stale_start, what);
    endtask

    // HOST_STALE counts each stale R beat, and the test has no write or queued read of the port
    // that a closure could also make stale
    static task check_stale_count(int port, logic [31:0] count_start, string what);
      logic [31:0] value;
      cpu.reg_read('h0B0, value);
      $display("%s: HOST_STALE rose by %0d, %0d stale beats expected", what, value - count_start,
               ref_model.stale_beats[port]);
      if (int'(value - count_start) != ref_model.stale_beats[port])
        error($sformatf("%s: HOST_STALE rose by %0d, expected %0d", what, value - count_start,
                        ref_model.stale_beats[port]));
    endtask

    static task test_dma_stale_link_down();
      stale_reads(1'b0);
    endtask

    static task test_dma_stale_contain();
      stale_reads(1'b1);
    endtask
  endclass

endpackage
