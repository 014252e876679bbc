// stand-in units for the flush handshakes, each with its own discard source
int                        unit_delay_max = 12;
int                        unit_discard_max = 3;
int                        msi_delay_max = 20;
bit                        units_report = 1;

logic [     NUM_PORTS-1:0] flush_done_q;
logic [     NUM_PORTS-1:0] reasm_done_q;
logic                      tags_done_q;
logic [NUM_ROOT_PORTS-1:0] answer_done_q;
logic                      msi_done_q;

// some units drop done with valid, others one cycle later
logic [     NUM_PORTS-1:0] late_drop;

assign contain.flush_done  = flush_done_q & (late_drop | {NUM_PORTS{contain.flush_valid}});
assign contain.reasm_done  = reasm_done_q & (late_drop | {NUM_PORTS{contain.reasm_valid}});
assign contain.tags_done   = tags_done_q;
assign contain.answer_done = answer_done_q;
assign stat.msi_done       = msi_done_q;

// a unit waits, reports its discards one per cycle, then raises done and holds it
typedef struct {
  bit busy;
  int wait_cycles;
  int discards;
} unit_t;

unit_t flush_unit[NUM_PORTS];
unit_t reasm_unit[NUM_PORTS];
unit_t tags_unit;
unit_t answer_unit[NUM_ROOT_PORTS];

// one cycle of a unit, giving done and a discard to report
function automatic unit_t step_unit(unit_t unit, bit valid, int delay_max, int discard_max,
                                    output bit done, output bit report);
  done   = 0;
  report = 0;
  if (!valid) begin
    unit.busy = 0;
    return unit;
  end
  if (!unit.busy) begin
    unit.busy = 1;
    unit.wait_cycles = $urandom_range(1, delay_max);
    unit.discards = $urandom_range(discard_max);
  end
  if (unit.discards > 0) begin
    unit.discards--;
    report = 1;
  end else if (unit.wait_cycles > 0) begin
    unit.wait_cycles--;
  end else begin
    done = 1;
  end
  return unit;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    flush_done_q  <= '0;
    reasm_done_q  <= '0;
    tags_done_q   <= 1'b0;
    answer_done_q <= '0;
    foreach (answer_unit[i]) answer_unit[i].busy = 0;
    foreach (flush_unit[i]) flush_unit[i].busy = 0;
    foreach (reasm_unit[i]) reasm_unit[i].busy = 0;
    tags_unit.busy = 0;
    for (int s = 0; s < SRC_BACKGROUND; s++) discard_valid[s] <= 1'b0;
  end else begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      automatic bit done;
      automatic bit report;
      automatic wk_discard_e kind;

      flush_unit[i] = step_unit(flush_unit[i], contain.flush_valid, unit_delay_max,
                                unit_discard_max, done, report);
      flush_done_q[i] <= done;
      kind = wk_discard_e'($urandom_range(2));
      if (units_report) begin
        discard_valid[SRC_FLUSH+i] <= report;
        discard_port[SRC_FLUSH+i]  <= contain.flush_port;
        discard_kind[SRC_FLUSH+i]  <= kind;
        if (report) model.counts[contain.flush_port][kind]++;
      end

      reasm_unit[i] = step_unit(reasm_unit[i], contain.reasm_valid, unit_delay_max,
                                unit_discard_max, done, report);
      reasm_done_q[i] <= done;
      kind = wk_discard_e'($urandom_range(2));
      if (units_report) begin
        discard_valid[SRC_REASM+i] <= report;
        discard_port[SRC_REASM+i]  <= contain.reasm_port;
        discard_kind[SRC_REASM+i]  <= kind;
        if (report) model.counts[contain.reasm_port][kind]++;
      end
    end
    begin
      automatic bit done;
      automatic bit report;
      tags_unit = step_unit(tags_unit, contain.tags_valid, unit_delay_max, 0, done, report);
      tags_done_q <= done;
    end

    // each port's table answers only its own step
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      automatic bit done;
      automatic bit report;
      answer_unit[p] = step_unit(
        answer_unit[p],
        contain.answer_valid && contain.answer_port == PORT_W'(p),
        unit_delay_max,
        0,
        done,
        report
      );
      answer_done_q[p] <= done;
    end
  end
end

// msi stand-in of the configuration space, done held until the request drops
int msi_wait;

always @(posedge clk) begin
  if (!rst_n) begin
    msi_done_q <= 1'b0;
    msi_wait = -1;
  end else if (!stat.msi_req) begin
    msi_done_q <= 1'b0;
    msi_wait = -1;
  end else if (!msi_done_q) begin
    if (msi_wait < 0) msi_wait = $urandom_range(msi_delay_max);
    else if (msi_wait == 0) msi_done_q <= 1'b1;
    else msi_wait--;
  end
end

// sequence monitor
int     sequences_seen;
int     contained_seen;
int     msi_seen;
int     port_contained_seen[NUM_ROOT_PORTS];
int     devsta_seen        [NUM_ROOT_PORTS] [4];
int     port_error_seen    [NUM_ROOT_PORTS];
int     upset_seen         [NUM_ROOT_PORTS];
int     host_error_seen;
longint pending_since      [NUM_ROOT_PORTS];
logic   flush_valid_q;
logic   reasm_valid_q;
logic   tags_valid_q;
logic   answer_valid_q;
logic   msi_req_q;
int     seq_port;
int     seq_stage;
longint seq_start_cycle;
longint notify_cycle       [NUM_ROOT_PORTS];
bit     notify_prev        [NUM_ROOT_PORTS];
longint answer_end_cycle;
longint answer_start_cycle;

always @(posedge clk) begin
  if (!rst_n) begin
    flush_valid_q  = 1'b0;
    reasm_valid_q  = 1'b0;
    tags_valid_q   = 1'b0;
    answer_valid_q = 1'b0;
    msi_req_q      = 1'b0;
    seq_port       = -1;
    seq_stage      = 0;
    foreach (notify_prev[p]) notify_prev[p] = 0;
  end else begin
    if (stat.host_error) host_error_seen++;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      for (int k = 0; k < 4; k++) if (stat.devsta_set[p][k]) devsta_seen[p][k]++;
      if (stat.port_error[p]) port_error_seen[p]++;
      if (upset_seen_now[p][UPSET_CONTAIN]) upset_seen[p]++;
      if (upset_seen_now[p] & ~(NUM_UPSET_GROUPS'(1) << UPSET_CONTAIN))
        fail("upset of another group");
      if (model.pending[p] && pending_since[p] < 0) pending_since[p] = cycle;
      if (!model.pending[p]) pending_since[p] = -1;
      if (model.notify[p] && !notify_prev[p]) notify_cycle[p] = cycle;
      notify_prev[p] = model.notify[p];
    end

    // step 2 starts a sequence, lowest waiting port first
    if (contain.flush_valid && !flush_valid_q) begin
      automatic int q = contain.flush_port;
      // a containment that reached the port as its flush ended gets a flush of its own
      automatic
      bit
      again = model.active == q && seq_stage == 6 && answer_end_cycle - notify_cycle[q] <= 2;
      sequences_seen++;
      if (again) begin
        model.active = -1;
        model.pending[q] = 1;
      end
      if (model.active >= 0)
        fail($sformatf("flush of port %0d during the sequence of port %0d", q, model.active));
      if (q >= NUM_ROOT_PORTS || !model.pending[q])
        fail($sformatf("flush of port %0d, which is not waiting", q));
      for (int r = 0; r < q; r++) begin
        if (model.pending[r] && pending_since[r] >= 0 && cycle - pending_since[r] > 4) begin
          fail($sformatf("port %0d served before waiting port %0d", q, r));
        end
      end
      model.pending[q] = 0;
      model.active = q;
      seq_port = q;
      seq_stage = 1;
      seq_start_cycle = cycle;
    end
    // the reassembly step waits for grants issued before the stop to cross
    if (contain.reasm_valid && !reasm_valid_q) begin
      if (seq_stage != 1 || contain.reasm_port != seq_port) fail("reassembly step out of order");
      if (cycle - seq_start_cycle < SETTLE_CYCLES)
        fail($sformatf("reassembly step %0d cycles in", cycle - seq_start_cycle));
      seq_stage = 2;
    end
    if (contain.tags_valid && !tags_valid_q) begin
      if (seq_stage != 2 || contain.tags_port != seq_port) fail("tags step out of order");
      seq_stage = 3;
    end
    if (!contain.tags_valid && tags_valid_q && seq_stage == 3) seq_stage = 4;

    // and so, later, do the answers
    if (contain.answer_valid && !answer_valid_q) begin
      if (seq_stage != 4 || contain.answer_port != seq_port) fail("answer step out of order");
      if (cycle - seq_start_cycle < SETTLE_CYCLES)
        fail($sformatf("answer step %0d cycles after the flush began", cycle - seq_start_cycle));
      seq_stage = 5;
    end
    if (!contain.answer_valid && answer_valid_q && seq_stage == 5) begin
      seq_stage = 6;
      answer_end_cycle = cycle;
      if (!model.notify[seq_port]) begin
        model.active = -1;
        seq_port = -1;
        seq_stage = 0;
      end
    end

    // step 5 of a containment
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      if (stat.port_contained[p]) begin
        port_contained_seen[p]++;
        contained_seen++;
        if (p != seq_port || seq_stage != 6 || !model.notify[p])
          fail($sformatf("port %0d contained outside step 5", p));
        for (int k = 0; k < NUM_DISCARD_KINDS; k++) begin
          check_value($sformatf("port %0d discard counter %0d at step 5", p, k), stat.count[p][k],
                      model.counts[p][k]);
        end
      end
    end
    if (stat.msi_req && !msi_req_q) begin
      msi_seen++;
      if (seq_stage != 6 || stat.msi_port != seq_port) fail("msi request outside step 5");
      if (!stat.port_contained[seq_port]) fail("msi request without PORT_CONTAINED");
    end
    if (!stat.msi_req && msi_req_q) begin
      model.notify[seq_port] = 0;
      model.active = -1;
      seq_port = -1;
      seq_stage = 0;
    end

    // step shown while a handshake runs
    if (contain.flush_valid) check_step(contain.flush_port, CONTAIN_FLUSH);
    if (contain.reasm_valid) check_step(contain.reasm_port, CONTAIN_REASM);
    if (contain.tags_valid) check_step(contain.tags_port, CONTAIN_TAGS);
    if (contain.answer_valid) check_step(contain.answer_port, CONTAIN_ANSWER);
    if (stat.msi_req) check_step(stat.msi_port, CONTAIN_LOG);

    flush_valid_q  = contain.flush_valid;
    reasm_valid_q  = contain.reasm_valid;
    tags_valid_q   = contain.tags_valid;
    answer_valid_q = contain.answer_valid;
    msi_req_q      = stat.msi_req;
  end
end

task automatic check_step(int p, wk_contain_step_e step);
  if (stat.step[p] != step)
    fail($sformatf("port %0d shows step %s, expected %s", p, stat.step[p].name(), step.name()));
  if (!stat.seq_active[p])
    fail($sformatf("port %0d sequence not active in step %s", p, step.name()));
  if (step != CONTAIN_LOG && !flushing[p])
    fail($sformatf("port %0d not flushing in step %s", p, step.name()));
endtask

// stimulus
task automatic idle_inputs();
  err_events    = '0;
  err_hdr_valid = '0;
  err_hdr       = '0;
  link_up       = '1;
  dl_active     = '1;
  stall_event   = '0;
  late_drop     = '0;
  for (int s = 0; s < NUM_SRC; s++) begin
    discard_valid[s] = 1'b0;
    discard_port[s]  = '0;
    discard_kind[s]  = DISCARD_POSTED;
  end
  stat.hot_reset        = '0;
  stat.err_status_clear = '0;
  stat.hdr_log_clear    = '0;
  stat.release_port     = '0;
  stat.trigger          = '0;
  stat.count_clear      = '0;
endtask

task automatic clear_seen();
  sequences_seen = 0;
  contained_seen = 0;
  msi_seen = 0;
  host_error_seen = 0;
  for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
    port_contained_seen[p] = 0;
    for (int k = 0; k < 4; k++) devsta_seen[p][k] = 0;
    port_error_seen[p] = 0;
    upset_seen[p] = 0;
    pending_since[p] = -1;
  end
endtask

task automatic reset_dut(int cycles);
  rst_n <= 1'b0;
  idle_inputs();
  wait_cycles(cycles);
  rst_n <= 1'b1;
  model.reset();
  apply_controls();
  clear_seen();
endtask

// errors of several ports in one cycle
task automatic inject_many(logic [NUM_PORTS-1:0][NUM_ERR-1:0] events,
                           logic [NUM_PORTS-1:0] hdr_valid, logic [NUM_PORTS-1:0][BEAT_W-1:0] hdr);
  @(posedge clk);
  err_events    <= events;
  err_hdr_valid <= hdr_valid;
  err_hdr       <= hdr;
  for (int p = 0; p < NUM_ROOT_PORTS; p++) model.record(p, events[p], hdr_valid[p], hdr[p]);
  if (events[HOST_PORT][ERR_UNCORR_INTERNAL]) model.host_errors++;
  @(posedge clk);
  err_events    <= '0;
  err_hdr_valid <= '0;
endtask

task automatic inject(int p, bit [NUM_ERR-1:0] events, bit hdr_valid = 0,
                      bit [BEAT_W-1:0] hdr = '0);
  logic [NUM_PORTS-1:0][NUM_ERR-1:0] all_events = '0;
  logic [NUM_PORTS-1:0]              all_valid = '0;
  logic [NUM_PORTS-1:0][ BEAT_W-1:0] all_hdr = '0;
  all_events[p] = events;
  all_valid[p]  = hdr_valid;
  all_hdr[p]    = hdr;
  inject_many(all_events, all_valid, all_hdr);
endtask

function automatic bit [BEAT_W-1:0] random_header();
  bit [BEAT_W-1:0] hdr;
  for (int k = 0; k < BEAT_W / 32; k++) hdr[32*k+:32] = $urandom;
  return hdr;
endfunction

task automatic strobe_trigger(int p);
  @(posedge clk);
  stat.trigger[p] <= 1'b1;
  model.contain(p, TRIGGER_REASON);
  @(posedge clk);
  stat.trigger[p] <= 1'b0;
endtask

task automatic strobe_release(int p);
  @(posedge clk);
  stat.release_port[p] <= 1'b1;
  model.release_port(p);
  @(posedge clk);
  stat.release_port[p] <= 1'b0;
endtask

task automatic drop_link(int p);
  @(posedge clk);
  link_up[p]   <= 1'b0;
  dl_active[p] <= 1'b0;
  model.port_reset(p);
endtask

task automatic raise_link(int p);
  @(posedge clk);
  link_up[p]   <= 1'b1;
  dl_active[p] <= 1'b1;
endtask

task automatic set_hot_reset(int p, bit value);
  @(posedge clk);
  if (value && !stat.hot_reset[p]) model.port_reset(p);
  stat.hot_reset[p] <= value;
endtask

// contained within the stop bound of the specification
task automatic expect_contained(int p);
  for (int n = 0; n < STOP_CYCLES; n++) begin
    @(posedge clk);
    if (stat.contained[p]) return;
  end
  fail($sformatf("port %0d not contained within %0d cycles", p, STOP_CYCLES));
endtask

// every sequence has ended and the counters have settled
task automatic wait_quiet();
  int waited = 0;
  bit busy;
  do begin
    @(posedge clk);
    busy = contain.flush_valid || contain.reasm_valid || contain.tags_valid ||
          contain.answer_valid || stat.msi_req ||
          stat.seq_active != '0 || model.active >= 0;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) busy |= model.pending[p] || model.notify[p];
    if (++waited > 20000) begin
      fail("sequences did not end");
      break;
    end
  end while (busy);
  wait_cycles(SETTLE);
endtask

// error recording of every port against the model
observed_t observed;

always @(posedge clk) begin
  for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
    observed.err_status[p]     = stat.err_status[p];
    observed.log_first[p]      = stat.log_first[p];
    observed.log_has_header[p] = stat.log_has_header[p];
    observed.log_valid[p]      = stat.log_valid[p];
    for (int dw = 0; dw < 4; dw++) observed.log_header[p][dw] = stat.log_header[p][dw];
    for (int k = 0; k < NUM_DISCARD_KINDS; k++) observed.count[p][k] = stat.count[p][k];
    observed.contained[p]       = stat.contained[p];
    observed.contained_units[p] = contain.contained[p];
    observed.seq_active[p]      = stat.seq_active[p];
    observed.step[p]            = stat.step[p];
    observed.reason[p]          = stat.reason[p];
    observed.flushing[p]        = flushing[p];
    observed.blocked[p]         = contain.blocked[p];
    observed.dl_active[p]       = dl_active[p];
    for (int k = 0; k < 4; k++) observed.devsta_seen[p][k] = devsta_seen[p][k];
    observed.port_error_seen[p] = port_error_seen[p];
  end
  observed.blocked[NUM_ROOT_PORTS] = contain.blocked[HOST_PORT];
  observed.host_error_seen = host_error_seen;
end

task automatic report_failures();
  while (model.failures.size() > 0) fail(model.failures.pop_front());
endtask

task automatic check_errors();
  wait_cycles(SETTLE);
  model.check_errors(observed);
  report_failures();
endtask

// full state at a quiet point
task automatic check_state();
  wait_cycles(SETTLE);
  model.check_state(observed);
  report_failures();
endtask
