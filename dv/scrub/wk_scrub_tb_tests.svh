// errors placed at the word each memory scrubs next
task automatic set_error(int r, int offset, bit double);
  case (r)
    0: g_ram[0].u_ram.set_error((g_ram[0].u_ram.pointer + offset) % RAM_WORDS[0], double);
    1: g_ram[1].u_ram.set_error((g_ram[1].u_ram.pointer + offset) % RAM_WORDS[1], double);
    2: g_ram[2].u_ram.set_error((g_ram[2].u_ram.pointer + offset) % RAM_WORDS[2], double);
    default: g_ram[3].u_ram.set_error((g_ram[3].u_ram.pointer + offset) % RAM_WORDS[3], double);
  endcase
endtask

task automatic clear_errors();
  g_ram[0].u_ram.clear_errors();
  g_ram[1].u_ram.clear_errors();
  g_ram[2].u_ram.clear_errors();
  g_ram[3].u_ram.clear_errors();
endtask

// functional read errors in one cycle
task automatic pulse_reads(logic [NUM_RAMS-1:0] sbe, logic [NUM_RAMS-1:0] dbe);
  @(posedge clk);
  read_sbe <= sbe;
  read_dbe <= dbe;
  @(posedge clk);
  read_sbe <= '0;
  read_dbe <= '0;
endtask

task automatic check_counts();
  wait_cycles(LATENCY);
  check_value("ECC_CORRECTED", stat.ecc_corrected, corrected);
  check_value("ECC_UNCORRECTABLE", stat.ecc_uncorrectable, uncorrectable);
  check_value("scrub double-bit interrupt events", dbe_events_seen, scrub_dbe_cycles);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check_value($sformatf("ERR_CORR_INTERNAL pulses of port %0d", p), port_corr_seen[p],
                port_corr_expected[p]);
    check_value($sformatf("ERR_UNCORR_INTERNAL pulses of port %0d", p), port_uncorr_seen[p],
                port_uncorr_expected[p]);
  end
endtask

// the log holds one of the events of the last cycle that had any
function automatic bit [31:0] ecc_record(ecc_event_t e, bit with_address);
  bit [31:0] record = '0;
  if (with_address) record[8:0] = e.address;
  record[15:12] = RAM_MEM[e.ram];
  record[19:16] = RAM_PORT[e.ram];
  record[20] = e.double;
  record[21] = e.scrub;
  record[31] = 1'b1;
  return record;
endfunction

task automatic check_ecc_last(bit with_address);
  bit matched = 0;
  wait_cycles(LATENCY);
  foreach (last_events[k]) begin
    bit [31:0] expected = ecc_record(last_events[k], with_address || last_events[k].scrub);
    bit [31:0] seen = stat.ecc_last;
    if (!with_address && !last_events[k].scrub) seen[8:0] = '0;
    if (seen == expected) matched = 1;
  end
  if (last_events.size() == 0) matched = stat.ecc_last == '0;
  if (!matched)
    fail($sformatf("ECC_LAST %08h matches no event of the last cycle with events", stat.ecc_last));
endtask

task automatic test_pacing();
  longint start;
  busy_percent = 75;
  clear_stats(1);
  start = cycle;
  passes_seen_at.delete();
  wait_cycles(PASS_WINDOW + 150_000);

  // every word within 2^20 cycles, from the start and between scrubs
  for (int r = 0; r < NUM_RAMS; r++) begin
    for (int a = 0; a < RAM_WORDS[r]; a++) begin
      if (cycle - scrubbed_at[r][a] > worst_gap) worst_gap = cycle - scrubbed_at[r][a];
    end
  end
  if (worst_gap > PASS_WINDOW) fail($sformatf("a word waited %0d cycles for its scrub", worst_gap));

  // SCRUB_PASSES advances in every window of 2^20 cycles
  if (passes_seen_at.size() == 0) begin
    fail("no scrub pass");
  end else begin
    longint previous = start;
    foreach (passes_seen_at[k]) begin
      if (passes_seen_at[k] - previous > PASS_WINDOW)
        fail("SCRUB_PASSES held for more than 2^20 cycles");
      previous = passes_seen_at[k];
    end
    if (cycle - previous > PASS_WINDOW)
      fail("SCRUB_PASSES held for more than 2^20 cycles at the end");
  end
  for (int r = 0; r < NUM_RAMS; r++) begin
    $display("memory %0d: %0d words scrubbed in %0d intervals", r, words_scrubbed[r],
             (cycle - start) / INTERVAL);
  end
  $display("%0d passes, longest wait of a word %0d cycles", passes_seen_at.size(), worst_gap);

  // no new scrub while disabled
  blk.scrub_enable <= 1'b0;
  wait_cycles(2 * INTERVAL);
  begin
    longint words[NUM_RAMS];
    for (int r = 0; r < NUM_RAMS; r++) words[r] = words_scrubbed[r];
    wait_cycles(4 * INTERVAL);
    for (int r = 0; r < NUM_RAMS; r++)
    check_value("words scrubbed while disabled", words_scrubbed[r], words[r]);
  end
endtask

// a pass ends when each word of each memory was scrubbed since the last pass ended
task automatic test_pass_count();
  bit     covered      [NUM_RAMS][512];
  int     remaining;
  longint expected = 0;
  busy_percent = 50;

  remaining = 0;
  foreach (RAM_WORDS[r]) remaining += RAM_WORDS[r];
  foreach (covered[r, a]) covered[r][a] = 0;
  repeat (700_000) begin
    @(posedge clk);
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (ack_now[r] && !covered[r][addr_now[r]]) begin
        covered[r][addr_now[r]] = 1;
        remaining--;
      end
    end
    if (remaining == 0) begin
      expected++;
      foreach (covered[r, a]) covered[r][a] = 0;
      foreach (RAM_WORDS[r]) remaining += RAM_WORDS[r];
    end
  end
  blk.scrub_enable <= 1'b0;
  wait_cycles(2 * INTERVAL);
  check_value("SCRUB_PASSES", stat.passes, expected);
endtask

task automatic test_ecc_count();
  busy_percent = 60;
  for (int round = 0; round < 300; round++) begin
    // scrub errors on memories 0 and 1, functional ones on 2 and 3, several in one cycle
    if (round % 3 == 0) set_error($urandom_range(1), $urandom_range(3), $urandom_range(1));
    if (round % 2 == 0) set_error(0, 0, 0);
    if (round % 5 == 0) set_error(1, 0, 1);
    pulse_reads({2'($urandom), 2'b00}, {2'($urandom), 2'b00});
    wait_cycles($urandom_range(100, 1000));
  end
  check_counts();
  check_value("a scrub double-bit error was seen", scrub_dbe_cycles > 0, 1);
endtask

task automatic test_ecc_last();
  busy_percent = 30;
  for (int round = 0; round < 120; round++) begin
    case (round % 4)
      0: pulse_reads(NUM_RAMS'($urandom_range(1, 15)), '0);
      1: pulse_reads('0, NUM_RAMS'($urandom_range(1, 15)));
      default: begin
        int r = $urandom_range(NUM_RAMS - 1);
        // the next word too, in case the pointed one is already being scrubbed
        clear_errors();
        set_error(r, 0, round % 4 == 3);
        set_error(r, 1, round % 4 == 3);
        wait_cycles(3 * INTERVAL);
      end
    endcase
    check_ecc_last(0);

    // VALID is write-1-to-clear and the other fields stay
    if (round % 3 == 0) begin
      bit [31:0] before_clear = stat.ecc_last;
      @(posedge clk);
      stat.ecc_last_clear <= 1'b1;
      @(posedge clk);
      stat.ecc_last_clear <= 1'b0;
      wait_cycles(2);
      check_value("ECC_LAST after clearing VALID", stat.ecc_last, before_clear & 32'h7FFF_FFFF);
    end
  end

  // a new event in the cycle of the clear keeps VALID set
  for (int round = 0; round < 8; round++) begin
    fork
      pulse_reads(NUM_RAMS'(1) << (round % NUM_RAMS), '0);
      begin
        // the event reaches the log four cycles after it is presented
        wait_cycles(4);
        stat.ecc_last_clear <= 1'b1;
        @(posedge clk);
        stat.ecc_last_clear <= 1'b0;
      end
    join
    wait_cycles(LATENCY);
    check_value("ECC_LAST VALID after an event in the cycle of its clear", stat.ecc_last[31], 1);
  end
endtask

// tmr disagreements, several sources and groups in one cycle
task automatic test_upset_log();
  longint count = 0;
  bit [7:0] status = 0;
  bit [31:0] records[$];
  upset_events_seen = 0;

  for (int round = 0; round < 400; round++) begin
    logic [NUM_UPSET_SRC-1:0][NUM_UPSET_GROUPS-1:0] drive = '0;
    int cycles_with_upsets = 0;
    for (int s = 0; s < NUM_UPSET_SRC; s++) begin
      if ($urandom_range(2) == 0)
        drive[s] = NUM_UPSET_GROUPS'($urandom) & NUM_UPSET_GROUPS'($urandom);
    end
    if (drive == '0)
      drive[$urandom_range(NUM_UPSET_SRC-1)] = NUM_UPSET_GROUPS'(1) << $urandom_range(7);
    @(posedge clk);
    upset_drive <= drive;
    records.delete();
    for (int s = 0; s < NUM_UPSET_SRC; s++) begin
      for (int g = 0; g < NUM_UPSET_GROUPS; g++) begin
        if (drive[s][g]) begin
          count++;
          status[g] = 1;
          records.push_back({1'b1, 19'd0, UPSET_PORT[s], 5'd0, 3'(g)});
        end
      end
    end
    @(posedge clk);
    upset_drive <= '0;
    wait_cycles(LATENCY);
    check_value("UPSET_COUNT", stat.upset_count, count);
    check_value("UPSET_STATUS", stat.upset_status, status);
    if (!(stat.upset_last inside {records}))
      fail($sformatf("UPSET_LAST %08h is none of the last cycle's upsets", stat.upset_last));
    check_value("upset interrupt events", upset_events_seen, round + 1);

    // write-1-to-clear of status bits and of VALID
    if (round % 4 == 0) begin
      bit [ 7:0] clear = 8'($urandom);
      bit [31:0] last = stat.upset_last;
      @(posedge clk);
      stat.upset_status_clear <= clear;
      stat.upset_last_clear   <= 1'b1;
      @(posedge clk);
      stat.upset_status_clear <= '0;
      stat.upset_last_clear   <= 1'b0;
      status &= ~clear;
      wait_cycles(2);
      check_value("UPSET_STATUS after a clear", stat.upset_status, status);
      check_value("UPSET_LAST after clearing VALID", stat.upset_last, last & 32'h7FFF_FFFF);
    end
  end

  // a disagreement in the cycle of the clear keeps the bit
  for (int g = 0; g < NUM_UPSET_GROUPS; g++) begin
    fork
      begin
        @(posedge clk);
        upset_drive[0] <= NUM_UPSET_GROUPS'(1) << g;
        @(posedge clk);
        upset_drive[0] <= '0;
      end
      begin
        // the disagreement reaches the status two cycles after it is presented
        wait_cycles(2);
        stat.upset_status_clear <= 8'(1) << g;
        stat.upset_last_clear   <= 1'b1;
        @(posedge clk);
        stat.upset_status_clear <= '0;
        stat.upset_last_clear   <= 1'b0;
      end
    join
    wait_cycles(LATENCY);
    check_value("UPSET_STATUS bit set in the cycle of its clear", stat.upset_status[g], 1);
  end
endtask

task automatic test_reset_mid();
  for (int round = 0; round < 6; round++) begin
    busy_percent = 40;
    for (int k = 0; k < 20; k++)
    set_error($urandom_range(NUM_RAMS - 1), $urandom_range(8), $urandom_range(1));
    upset_drive[1] <= 8'hFF;
    wait_cycles($urandom_range(3000, 9000));
    upset_drive[1] <= '0;
    rst_n <= 1'b0;
    wait_cycles($urandom_range(1, 5));
    rst_n <= 1'b1;
    @(posedge clk);
    check_value("passes after reset", stat.passes, 0);
    check_value("corrected after reset", stat.ecc_corrected, 0);
    check_value("uncorrectable after reset", stat.ecc_uncorrectable, 0);
    check_value("ECC_LAST after reset", stat.ecc_last, 0);
    check_value("UPSET_STATUS after reset", stat.upset_status, 0);
    check_value("UPSET_COUNT after reset", stat.upset_count, 0);
    check_value("UPSET_LAST after reset", stat.upset_last, 0);
    clear_stats(1);
    dbe_events_seen = 0;
    clear_errors();

    // scrubbing resumes within an interval
    wait_cycles(INTERVAL + 100);
    for (int r = 0; r < NUM_RAMS; r++) begin
      check_value($sformatf("memory %0d scrubbed after reset", r), words_scrubbed[r] > 0, 1);
    end
    check_counts();
  end
endtask

// events of one memory in one cycle, each to be counted
task automatic test_same_ram_events();
  busy_percent = 0;
  for (int round = 0; round < 4; round++) begin
    clear_errors();
    set_error(0, 0, 0);
    // functional errors on memory 0 in every cycle, so one meets the scrub of the bad word
    fork
      begin
        @(posedge clk);
        read_sbe[0] <= (round % 2 == 0);
        read_dbe[0] <= (round % 2 == 1);
        wait_cycles(2 * INTERVAL);
        read_sbe[0] <= 1'b0;
        read_dbe[0] <= 1'b0;
      end
    join
    check_counts();
  end
endtask

// the log of a functional read names the word it read
task automatic test_functional_address();
  for (int round = 0; round < 4; round++) begin
    int r = round % NUM_RAMS;
    int address = $urandom_range(1, RAM_WORDS[r] - 1);
    read_addr[r] = 9'(address);
    pulse_reads(NUM_RAMS'(1) << r, '0);
    wait_cycles(2);
    last_events.delete();
    last_events.push_back('{at: cycle, ram: r, scrub: 0, double: 0, address: address});
    check_ecc_last(1);
  end
endtask
