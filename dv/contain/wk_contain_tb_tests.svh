  // uncorrectable classes that contain at reset
  int containing_classes[] = '{8, 11, 15, 16, 18, 19, 21};

  function automatic int pick_containing();
    return containing_classes[$urandom_range(containing_classes.size() - 1)];
  endfunction

  task automatic test_sequence();
    int order[NUM_ROOT_PORTS];

    foreach (order[p]) order[p] = p;
    for (int round = 0; round < 3; round++) begin
      order.shuffle();
      unit_delay_max = (round == 0) ? 2 : 30;
      late_drop = NUM_PORTS'($urandom);
      foreach (order[k]) begin
        int p = order[k];
        int earlier = port_contained_seen[p];
        if ((k + round) % 3 == 0) begin
          strobe_trigger(p);
        end else begin
          int c = pick_containing();
          inject(p, NUM_ERR'(1) << c, WITH_HEADER[c], random_header());
        end
        expect_contained(p);
        check_value("link state blocked", contain.blocked[p], 1);
        wait_quiet();
        check_state();
        check_value($sformatf("port %0d PORT_CONTAINED events", p), port_contained_seen[p], earlier + 1);

        // contained, so a second error or trigger starts nothing
        strobe_trigger(p);
        inject(p, NUM_ERR'(1) << pick_containing());
        wait_quiet();
        check_value($sformatf("port %0d PORT_CONTAINED events after a repeat", p),
                    port_contained_seen[p], earlier + 1);
        strobe_release(p);
        wait_cycles(4);
        check_state();
      end
    end
    check_value("sequences", sequences_seen, 3 * NUM_ROOT_PORTS);
    check_value("msi requests", msi_seen, 3 * NUM_ROOT_PORTS);
  endtask

  task automatic randomize_controls();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      model.controls[p].mask       = 24'($urandom) & 24'($urandom);
      model.controls[p].severity   = 24'($urandom) & UNCORRECTABLE;
      model.controls[p].contain_en = 24'($urandom) & 24'($urandom) & 24'($urandom) & UNCORRECTABLE;
      model.controls[p].report_en  = 4'($urandom);
      model.controls[p].root_en    = 3'($urandom);
    end
    @(posedge clk);
    apply_controls();
  endtask

  task automatic test_mask_enable();
    for (int round = 0; round < 400; round++) begin
      logic [NUM_PORTS-1:0][NUM_ERR-1:0] events = '0;
      logic [NUM_PORTS-1:0]              hdr_valid = '0;
      logic [NUM_PORTS-1:0][BEAT_W-1:0]  hdr = '0;

      if (round % 40 == 0) begin
        wait_quiet();
        check_state();
        for (int p = 0; p < NUM_ROOT_PORTS; p++) if (model.contained[p]) strobe_release(p);
        randomize_controls();
      end

      // one to three ports, one to three classes each, sometimes a class of the host port
      repeat ($urandom_range(1, 3)) begin
        int p = $urandom_range(NUM_ROOT_PORTS - 1);
        repeat ($urandom_range(1, 3)) events[p][$urandom_range(NUM_ERR - 1)] = 1'b1;
        hdr_valid[p] = ($urandom_range(3) != 0);
        hdr[p] = random_header();
      end
      if (round % 5 == 0) events[HOST_PORT] = NUM_ERR'($urandom);
      inject_many(events, hdr_valid, hdr);

      // clears of status bits and of the log
      if (round % 7 == 0) begin
        int       p = $urandom_range(NUM_ROOT_PORTS - 1);
        bit [23:0] bits = 24'($urandom);
        @(posedge clk);
        stat.err_status_clear[p] <= bits & VALID;
        model.status[p] &= ~bits;
        @(posedge clk);
        stat.err_status_clear[p] <= '0;
      end
      if (round % 11 == 0) begin
        int p = $urandom_range(NUM_ROOT_PORTS - 1);
        @(posedge clk);
        stat.hdr_log_clear[p] <= 1'b1;
        model.log[p].valid = 0;
        @(posedge clk);
        stat.hdr_log_clear[p] <= 1'b0;
      end
      check_errors();
    end

    // a status bit set in the cycle of its clear stays set
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      model.controls[p].mask = 0;
      model.controls[p].contain_en = 0;
    end
    apply_controls();
    for (int round = 0; round < 8; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      int c = $urandom_range(0, 5);
      inject(p, NUM_ERR'(1) << c);
      wait_cycles(SETTLE);
      fork
        inject(p, NUM_ERR'(1) << c);
        begin
          // the event reaches the status register two cycles after it is presented
          wait_cycles(2);
          stat.err_status_clear[p] <= NUM_ERR'(1) << c;
          @(posedge clk);
          stat.err_status_clear[p] <= '0;
        end
      join
      check_errors();
    end
    wait_quiet();
  endtask

  // upsets written into one copy of the contained state
  event upset_event;
  int   upset_port;
  int   upset_copy;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_flip
    always @(upset_event) begin
      if (upset_port == p) begin
        case (upset_copy)
          0: dut.u_seq.g_port[p].u_contained.copy_a = !dut.u_seq.g_port[p].u_contained.copy_a;
          1: dut.u_seq.g_port[p].u_contained.copy_b = !dut.u_seq.g_port[p].u_contained.copy_b;
          default: dut.u_seq.g_port[p].u_contained.copy_c = !dut.u_seq.g_port[p].u_contained.copy_c;
        endcase
      end
    end
  end

  task automatic flip(int p);
    @(posedge clk);
    #1;
    upset_port = p;
    upset_copy = $urandom_range(2);
    ->upset_event;
    model.record(p, NUM_ERR'(1) << ERR_CORR_INTERNAL, 0, '0);
  endtask

  task automatic test_tmr_upset();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        int earlier = sequences_seen;
        int upsets = upset_seen[p];
        flip(p);
        wait_cycles(SETTLE);
        check_value($sformatf("port %0d upset reports", p), upset_seen[p], upsets + 1);
        check_value($sformatf("port %0d sequences after an upset", p), sequences_seen, earlier);
        check_state();

        // the same upset of a contained port
        strobe_trigger(p);
        expect_contained(p);
        wait_quiet();
        earlier = sequences_seen;
        flip(p);
        wait_cycles(SETTLE);
        check_value($sformatf("port %0d upset reports", p), upset_seen[p], upsets + 2);
        check_value($sformatf("port %0d sequences after an upset", p), sequences_seen, earlier);
        check_state();
        strobe_release(p);
      end
    end
  endtask

  task automatic test_release();
    for (int round = 0; round < 12; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      int c = pick_containing();
      bit [23:0] status_before;

      // a release during the sequence is ignored
      unit_delay_max = 20;
      inject(p, NUM_ERR'(1) << c, 1, random_header());
      expect_contained(p);
      repeat ($urandom_range(0, 30)) @(posedge clk);
      if (stat.seq_active[p]) strobe_release(p);
      wait_quiet();
      check_state();

      // after the sequence it releases the port, keeping status and log
      status_before = stat.err_status[p];
      strobe_release(p);
      wait_cycles(4);
      check_state();
      check_value("status kept over release", stat.err_status[p], status_before);

      // a release and a new error reaching the sequencer in one cycle contain again
      strobe_trigger(p);
      wait_quiet();
      c = pick_containing();
      fork
        inject(p, NUM_ERR'(1) << c);
        begin
          // the error path has one register stage more than the release strobe
          wait_cycles(2);
          stat.release_port[p] <= 1'b1;
          @(posedge clk);
          stat.release_port[p] <= 1'b0;
        end
      join
      model.release_port(p);
      model.contain(p, 5'(c));
      wait_quiet();
      check_value("contained again after release and error", stat.contained[p], 1);
      check_state();
      strobe_release(p);
      wait_cycles(4);
      check_state();
    end
  endtask

  task automatic test_link_down_flush();
    for (int round = 0; round < 10; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      unit_delay_max = (round % 2) ? 3 : 25;
      drop_link(p);
      wait_cycles(3);
      check_value("flushing after link down", flushing[p], 1);
      check_value("blocked after link down", contain.blocked[p], 1);
      wait_quiet();
      check_state();
      raise_link(p);
      wait_cycles(2);
      check_value("blocked after the link returns", contain.blocked[p], 0);
    end

    // a link down of a contained port adds nothing
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      int earlier;
      strobe_trigger(p);
      wait_quiet();
      earlier = sequences_seen;
      drop_link(p);
      wait_cycles(20);
      check_value("sequences after link down of a contained port", sequences_seen, earlier);
      raise_link(p);
      strobe_release(p);
      wait_cycles(4);
      check_state();
    end

    // several ports at once
    for (int p = 0; p < NUM_ROOT_PORTS; p += 2) drop_link(p);
    wait_quiet();
    check_state();
    check_value("msi requests of port resets", msi_seen, NUM_ROOT_PORTS);
    for (int p = 0; p < NUM_ROOT_PORTS; p += 2) raise_link(p);
  endtask

  task automatic test_hot_reset_flush();
    for (int round = 0; round < 10; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      int earlier = sequences_seen;
      set_hot_reset(p, 1);
      wait_cycles(3);
      check_value("blocked in hot reset", contain.blocked[p], 1);
      check_value("flushing in hot reset", flushing[p], 1);

      // the link falls while the hot reset flush is waiting or running
      wait_cycles($urandom_range(1, 8));
      drop_link(p);
      wait_quiet();
      check_state();
      check_value("one flush for a hot reset and its link down", sequences_seen, earlier + 1);
      set_hot_reset(p, 0);
      raise_link(p);
      wait_cycles(10);
      check_value("no flush when the hot reset ends", sequences_seen, earlier + 1);
    end

    // a hot reset of a contained port adds nothing
    strobe_trigger(3);
    wait_quiet();
    begin
      int earlier = sequences_seen;
      set_hot_reset(3, 1);
      wait_cycles(20);
      check_value("sequences after a hot reset of a contained port", sequences_seen, earlier);
      set_hot_reset(3, 0);
    end
    strobe_release(3);
    wait_cycles(4);
    check_value("port resets send no msi", msi_seen, 1);
  endtask

  task automatic test_two_ports();
    for (int round = 0; round < 8; round++) begin
      int a = $urandom_range(NUM_ROOT_PORTS - 2);
      int b = $urandom_range(a + 1, NUM_ROOT_PORTS - 1);
      logic [NUM_PORTS-1:0][NUM_ERR-1:0] events = '0;
      unit_delay_max = 15;

      // both in one cycle: both stop at once and take the flush in turn
      events[a] = NUM_ERR'(1) << pick_containing();
      events[b] = NUM_ERR'(1) << pick_containing();
      inject_many(events, '0, '0);
      wait_cycles(STOP_CYCLES);
      check_value("first port contained", stat.contained[a], 1);
      check_value("second port contained", stat.contained[b], 1);
      check_value("second port sequence active", stat.seq_active[b], 1);
      if (!(stat.step[b] inside {CONTAIN_STOP, CONTAIN_FLUSH}))
        fail($sformatf("second port shows step %s after step 1", stat.step[b].name()));

      // a third port joins during the first sequence
      if (b - a > 1) begin
        int c = $urandom_range(a + 1, b - 1);
        wait (contain.reasm_valid);
        strobe_trigger(c);
      end
      wait_quiet();
      check_state();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) if (model.contained[p]) strobe_release(p);
      wait_cycles(4);
    end
  endtask

  // One unit never answers one port's step. The step ends at its bound, the port's
  // sequence goes on, and the step is logged in FORCED, with INCOMPLETE unless the
  // forced reassembly finished.
  task automatic stall_round(int p, int step_index, int force_delay);
    unit_delay_max = 10;
    flush_stall_port  = (step_index == BOUND_FLUSH) ? p : -1;
    reasm_stall_port  = (step_index == BOUND_REASM) ? p : -1;
    tags_stall_port   = (step_index == BOUND_TAGS) ? p : -1;
    answer_stall_port = (step_index == BOUND_ANSWER) ? p : -1;
    reasm_force_delay = force_delay;
    strobe_trigger(p);
    model.forced[p][step_index] = 1;
    model.incomplete[p] = !(step_index == BOUND_REASM && force_delay > 0);
    expect_contained(p);
    wait_quiet();
    check_state();
    flush_stall_port  = -1;
    reasm_stall_port  = -1;
    tags_stall_port   = -1;
    answer_stall_port = -1;
    strobe_release(p);
    wait_cycles(4);
  endtask

  task automatic test_bound_steps();
    for (int round = 0; round < 2; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      int forces = forces_seen;
      stall_round(p, BOUND_FLUSH, 0);
      stall_round(p, BOUND_REASM, 0);
      stall_round(p, BOUND_REASM, 40);
      stall_round(p, BOUND_TAGS, 0);
      stall_round(p, BOUND_ANSWER, 0);
      check_value("reassembly steps forced", forces_seen, forces + 2);

      // the next sequence of the port clears the log
      strobe_trigger(p);
      wait_quiet();
      check_state();
      check_value("reassembly steps forced", forces_seen, forces + 2);
      strobe_release(p);
      wait_cycles(4);
    end

    // a port reset that meets a stuck unit logs it too, without containing the port
    begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      answer_stall_port = p;
      drop_link(p);
      model.forced[p][BOUND_ANSWER] = 1;
      model.incomplete[p] = 1;
      wait_quiet();
      check_state();
      answer_stall_port = -1;
      raise_link(p);
      wait_cycles(4);
    end
  endtask

  // The first port's own reassembly never answers. A second port contained a few cycles
  // later flushes while the first waits, and both sequences end within their bounds.
  task automatic test_two_ports_stuck();
    for (int round = 0; round < 8; round++) begin
      int a = $urandom_range(NUM_ROOT_PORTS - 1);
      int b = (a + $urandom_range(1, NUM_ROOT_PORTS - 1)) % NUM_ROOT_PORTS;
      int gap = $urandom_range(0, 6);
      int force_delay = (round % 2) ? 40 : 0;
      int forces = forces_seen;
      longint b_flush = -1;
      unit_delay_max = 12;
      reasm_stall_port = a;
      reasm_force_delay = force_delay;

      inject(a, NUM_ERR'(1) << pick_containing());
      model.forced[a][BOUND_REASM] = 1;
      model.incomplete[a] = (force_delay == 0);
      wait_cycles(gap);
      strobe_trigger(b);
      fork
        begin
          wait (contain.flush_valid && contain.flush_port == PORT_W'(b));
          b_flush = cycle;
        end
        wait_quiet();
      join
      check_state();

      // the second port flushed while the first was stuck in its reassembly step
      if (b_flush < 0 || b_flush > reasm_end[a])
        fail($sformatf("port %0d flushed at %0d, after port %0d's reassembly ended at %0d", b,
                       b_flush, a, reasm_end[a]));
      if (sequence_end[a] - sequence_start[a] > OWN_BOUND)
        fail($sformatf("port %0d sequence took %0d cycles", a,
                       sequence_end[a] - sequence_start[a]));
      if (sequence_end[b] - sequence_start[b] > OWN_BOUND + CONTAIN_REASM_BOUND)
        fail($sformatf("port %0d sequence took %0d cycles", b,
                       sequence_end[b] - sequence_start[b]));
      check_value("reassembly steps forced", forces_seen, forces + 1);
      reasm_stall_port = -1;
      strobe_release(a);
      strobe_release(b);
      wait_cycles(4);
    end
  endtask

  task automatic test_credit_stall_contain();
    for (int round = 0; round < 8; round++) begin
      int j = $urandom_range(NUM_ROOT_PORTS - 1);
      int i = $urandom_range(NUM_PORTS - 1);
      @(posedge clk);
      stall_event[i][j] <= 1'b1;
      model.record(j, NUM_ERR'(1) << ERR_CREDIT_STALL, 0, '0);
      @(posedge clk);
      stall_event[i][j] <= 1'b0;
      expect_contained(j);
      wait_quiet();
      check_value("reason of a credit stall", stat.reason[j], ERR_CREDIT_STALL);
      check_state();
      strobe_release(j);
    end

    // with its containment disabled a stall is only recorded
    for (int p = 0; p < NUM_ROOT_PORTS; p++) model.controls[p].contain_en[ERR_CREDIT_STALL] = 0;
    apply_controls();
    for (int round = 0; round < 8; round++) begin
      int j = $urandom_range(NUM_ROOT_PORTS - 1);
      @(posedge clk);
      stall_event[$urandom_range(NUM_PORTS - 1)][j] <= 1'b1;
      model.record(j, NUM_ERR'(1) << ERR_CREDIT_STALL, 0, '0);
      @(posedge clk);
      stall_event <= '0;
    end
    wait_quiet();
    check_state();
  endtask

  task automatic test_contain_during_flush();
    for (int round = 0; round < 8; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      int earlier = sequences_seen;
      unit_delay_max = 40;
      drop_link(p);
      wait (contain.flush_valid && contain.flush_port == p);
      wait_cycles(2);
      inject(p, NUM_ERR'(1) << pick_containing());
      expect_contained(p);
      wait_quiet();
      check_state();
      check_value("one flush for a port reset and a containment", sequences_seen, earlier + 1);
      check_value("msi after the flush", msi_seen, round + 1);
      raise_link(p);
      strobe_release(p);
      wait_cycles(4);
    end

    // a containment at each cycle around the end of a port reset flush
    unit_delay_max = 1;
    for (int offset = 0; offset < 8; offset++) begin
      int p = offset % NUM_ROOT_PORTS;
      int earlier = msi_seen;
      drop_link(p);
      wait (contain.answer_valid && contain.answer_port == p);
      wait_cycles(offset);
      inject(p, NUM_ERR'(1) << pick_containing());
      wait_quiet();
      check_state();
      check_value("one msi for a containment at the end of a flush", msi_seen, earlier + 1);
      raise_link(p);
      strobe_release(p);
      wait_cycles(4);
    end
  endtask

  task automatic test_discard_counts();
    // every source is driven here, several events a cycle
    units_report = 0;
    for (int round = 0; round < 2000; round++) begin
      int port = $urandom_range(NUM_ROOT_PORTS - 1);
      wk_discard_e kind = wk_discard_e'($urandom_range(NUM_DISCARD_KINDS - 1));
      @(posedge clk);
      for (int s = 0; s < NUM_SRC; s++) begin
        bit hit = ($urandom_range(3) == 0);
        // half the cycles put every event on one port and kind
        int event_port = (round % 2) ? port : $urandom_range(NUM_PORTS - 1);
        wk_discard_e event_kind = (round % 2) ? kind : wk_discard_e'($urandom_range(NUM_DISCARD_KINDS - 1));
        discard_valid[s] <= hit;
        discard_port[s]  <= PORT_W'(event_port);
        discard_kind[s]  <= event_kind;
        if (hit && event_port < NUM_ROOT_PORTS) model.counts[event_port][event_kind]++;
      end
      if (round % 97 == 0) begin
        @(posedge clk);
        for (int s = 0; s < NUM_SRC; s++) discard_valid[s] <= 1'b0;
        check_state();
        stat.count_clear[port][kind] <= 1'b1;
        model.counts[port][kind] = 0;
        @(posedge clk);
        stat.count_clear[port][kind] <= 1'b0;
      end
    end
    @(posedge clk);
    for (int s = 0; s < NUM_SRC; s++) discard_valid[s] <= 1'b0;
  endtask

  // Link down, hot reset and containment of ports with 0, 1, 239 and 2048 tlps
  // unacknowledged, and random counts, the shortest sequences first. The model
  // takes the count at the cause, and DISCARD_REPLAY must match it when the
  // sequence ends and still 300 cycles later.
  task automatic test_replay_drop();
    int sizes[4] = '{0, 1, 239, MAX_UNACKED};
    int checked_before;
    for (int round = 0; round < 24; round++) begin
      int p = $urandom_range(NUM_ROOT_PORTS - 1);
      int other = (p + 1 + $urandom_range(NUM_ROOT_PORTS - 2)) % NUM_ROOT_PORTS;
      int cause = round % 3;
      bit two = round >= 12 && cause == 0;
      unit_delay_max = round < 12 ? 1 : 12;
      replay_unacked[p] = round < 12 ? sizes[round/3] : $urandom_range(1, MAX_UNACKED);
      if (two) replay_unacked[other] = $urandom_range(MAX_UNACKED);
      model.counts[p][DISCARD_REPLAY] += replay_unacked[p];
      if (two) model.counts[other][DISCARD_REPLAY] += replay_unacked[other];
      checked_before = replay_checked;
      case (cause)
        0: begin
          if (two) begin
            @(posedge clk);
            link_up[other]   <= 1'b0;
            dl_active[other] <= 1'b0;
            model.port_reset(other);
          end
          drop_link(p);
        end
        1: set_hot_reset(p, 1'b1);
        default: strobe_trigger(p);
      endcase
      wait_quiet();
      check_value($sformatf("replay count left to report at port %0d", p), replay_unacked[p], 0);
      if (replay_checked == checked_before) fail("no sequence ended");
      check_state();
      wait_cycles(300);
      check_state();
      case (cause)
        0: begin
          if (two) raise_link(other);
          raise_link(p);
        end
        1: set_hot_reset(p, 1'b0);
        default: strobe_release(p);
      endcase
      wait_cycles(4);
      check_state();
    end
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      if (replay_reports[p] != 0) $display("replay_drop: port %0d reported %0d drops", p,
                                           replay_reports[p]);
    end
  endtask

  task automatic test_reset_mid();
    for (int round = 0; round < 10; round++) begin
      unit_delay_max = 20;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if ($urandom_range(1)) inject(p, NUM_ERR'(1) << pick_containing());
      end
      strobe_trigger($urandom_range(NUM_ROOT_PORTS - 1));
      wait_cycles($urandom_range(5, 200));
      reset_dut($urandom_range(1, 4));

      // a trigger in the first cycle after reset
      stat.trigger[round%NUM_ROOT_PORTS] <= 1'b1;
      model.contain(round % NUM_ROOT_PORTS, TRIGGER_REASON);
      @(posedge clk);
      stat.trigger[round%NUM_ROOT_PORTS] <= 1'b0;
      expect_contained(round % NUM_ROOT_PORTS);
      wait_quiet();
      check_state();
      check_value("sequences after reset", sequences_seen, 1);
    end
  endtask
