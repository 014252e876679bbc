module wk_scrub_tb;
  import wk_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int NUM_RAMS = 4;
  localparam int NUM_UPSET_SRC = 3;
  localparam int INTERVAL = 1024;
  localparam longint PASS_WINDOW = 1 << 20;
  localparam int LATENCY = 6;

  localparam int RAM_WORDS[NUM_RAMS] = '{512, 512, 256, 128};
  localparam logic [NUM_RAMS-1:0][8:0] RAM_LAST = {9'd127, 9'd255, 9'd511, 9'd511};
  localparam logic [NUM_RAMS-1:0][3:0] RAM_MEM = {
    4'(MEM_REPLAY), 4'(MEM_RDBUF), 4'(MEM_VOQ_BANK1), 4'(MEM_POOL_BANK0)
  };
  localparam logic [NUM_RAMS-1:0][3:0] RAM_PORT = {4'd5, 4'd8, 4'd0, 4'd3};
  localparam logic [NUM_UPSET_SRC-1:0][3:0] UPSET_PORT = {4'd5, 4'd2, 4'd8};

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  string  test_name;

  wk_blk_cfg_if blk ();
  wk_scrub_if ram[NUM_RAMS] ();
  wk_upset_if upset[NUM_UPSET_SRC] ();
  wk_scrub_stat_if stat ();
  wk_err_if port_err[NUM_PORTS] ();

  wk_scrub #(
      .NUM_RAMS     (NUM_RAMS),
      .NUM_UPSET_SRC(NUM_UPSET_SRC),
      .RAM_LAST     (RAM_LAST),
      .RAM_MEM      (RAM_MEM),
      .RAM_PORT     (RAM_PORT),
      .UPSET_PORT   (UPSET_PORT),
      .INTERVAL     (INTERVAL)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (blk),
      .ram  (ram),
      .upset(upset),
      .stat (stat),
      .err  (port_err)
  );

  `include "wk_scrub_chk_bind.svh"

  // clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired in %s at cycle %0d", test_name, cycle);
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check_value(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s is %0h, expected %0h", what, seen, expected));
  endtask

  // tmr disagreements
  logic [NUM_UPSET_SRC-1:0][NUM_UPSET_GROUPS-1:0] upset_drive;

  for (genvar s = 0; s < NUM_UPSET_SRC; s++) begin : g_upset
    assign upset[s].disagree = upset_drive[s];
  end

  // stand-in memories
  int                       busy_percent;
  logic [NUM_RAMS-1:0]      busy;
  logic [NUM_RAMS-1:0]      read_sbe;
  logic [NUM_RAMS-1:0]      read_dbe;
  logic [NUM_RAMS-1:0][8:0] read_addr;

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    wk_scrub_tb_ram #(
        .WORDS(RAM_WORDS[r])
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .port     (ram[r]),
        .busy     (busy[r]),
        .read_sbe (read_sbe[r]),
        .read_dbe (read_dbe[r]),
        .read_addr(read_addr[r])
    );
  end

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAMS; r++) busy[r] <= ($urandom_range(99) < busy_percent);
  end

  // ecc events as the scrubber sees them, one cycle after the stand-ins drive them
  typedef struct {
    longint at;
    int     ram;
    bit     scrub;
    bit     double;
    int     address;
  } ecc_event_t;

  longint                          corrected;
  longint                          uncorrectable;
  longint                          scrub_dbe_cycles;
  ecc_event_t                      last_events         [        $];
  longint                          words_scrubbed      [ NUM_RAMS];
  longint                          scrubbed_at         [ NUM_RAMS] [512];
  longint                          worst_gap;
  logic       [ NUM_RAMS-1:0]      ack_now;
  logic       [ NUM_RAMS-1:0]      sbe_now;
  logic       [ NUM_RAMS-1:0]      dbe_now;
  logic       [ NUM_RAMS-1:0]      rd_sbe_now;
  logic       [ NUM_RAMS-1:0]      rd_dbe_now;
  logic       [ NUM_RAMS-1:0][8:0] addr_now;

  // error pulses of each port, expected from the owner of each memory and seen
  longint                          port_corr_expected  [NUM_PORTS];
  longint                          port_uncorr_expected[NUM_PORTS];
  longint                          port_corr_seen      [NUM_PORTS];
  longint                          port_uncorr_seen    [NUM_PORTS];
  logic       [NUM_PORTS-1:0]      corr_now;
  logic       [NUM_PORTS-1:0]      uncorr_now;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_err
    assign corr_now[p]   = port_err[p].event_pulse[ERR_CORR_INTERNAL];
    assign uncorr_now[p] = port_err[p].event_pulse[ERR_UNCORR_INTERNAL];
  end

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_watch
    assign ack_now[r]    = ram[r].ack;
    assign sbe_now[r]    = ram[r].sbe;
    assign dbe_now[r]    = ram[r].dbe;
    assign rd_sbe_now[r] = ram[r].rd_sbe;
    assign rd_dbe_now[r] = ram[r].rd_dbe;
    assign addr_now[r]   = ram[r].addr;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      automatic ecc_event_t cycle_events[$];
      automatic bit scrub_dbe = 0;
      automatic bit [NUM_PORTS-1:0] corr_port = '0;
      automatic bit [NUM_PORTS-1:0] uncorr_port = '0;
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ack_now[r]) begin
          automatic longint gap = cycle - scrubbed_at[r][addr_now[r]];
          if (gap > worst_gap) worst_gap = gap;
          scrubbed_at[r][addr_now[r]] = cycle;
          words_scrubbed[r]++;
        end
        if (ack_now[r] && (sbe_now[r] || dbe_now[r])) begin
          cycle_events.push_back('{at: cycle, ram: r, scrub: 1, double: dbe_now[r],
                                 address: addr_now[r]});
          if (dbe_now[r]) begin
            uncorrectable++;
            scrub_dbe = 1;
            uncorr_port[RAM_PORT[r]] = 1;
          end else begin
            corrected++;
            corr_port[RAM_PORT[r]] = 1;
          end
        end
        if (rd_sbe_now[r]) begin
          corrected++;
          corr_port[RAM_PORT[r]] = 1;
          cycle_events.push_back('{at: cycle, ram: r, scrub: 0, double: 0, address: -1});
        end
        if (rd_dbe_now[r]) begin
          uncorrectable++;
          cycle_events.push_back('{at: cycle, ram: r, scrub: 0, double: 1, address: -1});
        end
      end
      if (scrub_dbe) scrub_dbe_cycles++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (corr_port[p]) port_corr_expected[p]++;
        if (uncorr_port[p]) port_uncorr_expected[p]++;
        if (corr_now[p]) port_corr_seen[p]++;
        if (uncorr_now[p]) port_uncorr_seen[p]++;
      end
      if (cycle_events.size() > 0) last_events = cycle_events;
    end
  end

  task automatic clear_stats(bit all_words);
    corrected = 0;
    uncorrectable = 0;
    scrub_dbe_cycles = 0;
    last_events.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_corr_expected[p] = 0;
      port_uncorr_expected[p] = 0;
      port_corr_seen[p] = 0;
      port_uncorr_seen[p] = 0;
    end
    worst_gap = 0;
    for (int r = 0; r < NUM_RAMS; r++) begin
      words_scrubbed[r] = 0;
      if (all_words) foreach (scrubbed_at[r][a]) scrubbed_at[r][a] = cycle;
    end
  endtask

  // interrupt causes seen
  longint dbe_events_seen;
  longint upset_events_seen;
  longint passes_seen_at[$];
  logic [31:0] passes_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      passes_q = 0;
    end else begin
      if (stat.dbe_event) dbe_events_seen++;
      if (stat.upset_event) upset_events_seen++;
      if (stat.passes != passes_q) passes_seen_at.push_back(cycle);
      passes_q = stat.passes;
    end
  end

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    clear_stats(1);
    dbe_events_seen   = 0;
    upset_events_seen = 0;
    passes_seen_at.delete();
  endtask

  `include "wk_scrub_tb_tests.svh"

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    busy_percent = 0;
    read_sbe = '0;
    read_dbe = '0;
    read_addr = '0;
    blk.scrub_enable = 1'b1;
    blk.prescale = '0;
    blk.cpl_timeout = '0;
    blk.claim_wait = '0;
    blk.stall_limit = '0;
    stat.ecc_last_clear = 1'b0;
    stat.upset_status_clear = '0;
    stat.upset_last_clear = 1'b0;
    for (int s = 0; s < NUM_UPSET_SRC; s++) upset_drive[s] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pacing";
    reset_dut(4);

    case (test_name)
      "pacing": test_pacing();
      "pass_count": test_pass_count();
      "ecc_count": test_ecc_count();
      "ecc_last": test_ecc_last();
      "upset_log": test_upset_log();
      "reset_mid": test_reset_mid();
      "same_ram_events": test_same_ram_events();
      "functional_address": test_functional_address();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(8);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
