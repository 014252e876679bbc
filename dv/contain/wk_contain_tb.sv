module wk_contain_tb;
  import wk_pkg::*;
  import wk_reg_pkg::*;
  import wk_contain_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int NUM_SRC = 20;
  localparam int SRC_FLUSH = 0;
  localparam int SRC_REASM = NUM_PORTS;
  localparam int SRC_BACKGROUND = 2 * NUM_PORTS;
  localparam int STOP_CYCLES = 8;
  localparam int SETTLE = 6;
  localparam int SETTLE_CYCLES = 63;
  localparam int OWN_BOUND = CONTAIN_FLUSH_BOUND + CONTAIN_REASM_BOUND + CONTAIN_TAGS_BOUND +
      CONTAIN_ANSWER_BOUND + 4 * (CONTAIN_RAISE_BOUND + 2);
  localparam int SEQUENCE_BOUND = NUM_ROOT_PORTS * OWN_BOUND;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  string  test_name;

  wk_err_if err[NUM_PORTS] ();
  wk_discard_if discard[NUM_SRC] ();
  wk_replay_drop_if replay_drop[NUM_ROOT_PORTS] ();
  wk_contain_if contain ();
  wk_contain_stat_if stat ();
  wk_upset_if upset[NUM_ROOT_PORTS] ();

  logic [NUM_ROOT_PORTS-1:0]                     link_up;
  logic [NUM_ROOT_PORTS-1:0]                     dl_active;
  logic [     NUM_PORTS-1:0][NUM_ROOT_PORTS-1:0] stall_event;
  logic [NUM_ROOT_PORTS-1:0]                     flushing;

  wk_contain #(
      .NUM_DISCARD_SRC(NUM_SRC)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .err        (err),
      .discard    (discard),
      .replay_drop(replay_drop),
      .contain    (contain),
      .stat       (stat),
      .upset      (upset),
      .link_up    (link_up),
      .dl_active  (dl_active),
      .stall_event(stall_event),
      .flushing   (flushing)
  );

  `include "wk_contain_chk_bind.svh"

  contain_model model;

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

  // error sources, one cycle per injection
  logic [NUM_PORTS-1:0][NUM_ERR-1:0] err_events;
  logic [NUM_PORTS-1:0]              err_hdr_valid;
  logic [NUM_PORTS-1:0][ BEAT_W-1:0] err_hdr;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_err
    assign err[p].event_pulse = err_events[p];
    assign err[p].hdr_valid   = err_hdr_valid[p];
    assign err[p].hdr         = err_hdr[p];
  end

  // discard sources
  logic        [NUM_SRC-1:0]             discard_valid;
  logic        [NUM_SRC-1:0][PORT_W-1:0] discard_port;
  wk_discard_e [NUM_SRC-1:0]             discard_kind;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_discard
    assign discard[s].valid = discard_valid[s];
    assign discard[s].port  = discard_port[s];
    assign discard[s].kind  = discard_kind[s];
  end

  logic [NUM_ROOT_PORTS-1:0][NUM_UPSET_GROUPS-1:0] upset_seen_now;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_upset
    assign upset_seen_now[p] = upset[p].disagree;
  end

  // controls of the configuration space stand-in
  task automatic apply_controls();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      stat.err_mask[p]       = model.controls[p].mask;
      stat.err_severity[p]   = model.controls[p].severity & UNCORRECTABLE;
      stat.err_contain_en[p] = model.controls[p].contain_en & UNCORRECTABLE;
      stat.report_en[p]      = model.controls[p].report_en;
      stat.root_en[p]        = model.controls[p].root_en;
    end
  endtask

  `include "wk_contain_tb_units.svh"
  `include "wk_contain_tb_tests.svh"

  initial begin
    model  = new();
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    idle_inputs();
    apply_controls();
    if (!$value$plusargs("test=%s", test_name)) test_name = "sequence";
    reset_dut(4);

    case (test_name)
      "sequence": test_sequence();
      "mask_enable": test_mask_enable();
      "tmr_upset": test_tmr_upset();
      "release": test_release();
      "link_down_flush": test_link_down_flush();
      "hot_reset_flush": test_hot_reset_flush();
      "two_ports": test_two_ports();
      "bound_steps": test_bound_steps();
      "two_ports_stuck": test_two_ports_stuck();
      "credit_stall_contain": test_credit_stall_contain();
      "contain_during_flush": test_contain_during_flush();
      "discard_counts": test_discard_counts();
      "replay_drop": test_replay_drop();
      "reset_mid": test_reset_mid();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_quiet();
    check_state();
    $display("%s: %0d sequences, %0d containments, %0d msi requests", test_name, sequences_seen,
             contained_seen, msi_seen);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
