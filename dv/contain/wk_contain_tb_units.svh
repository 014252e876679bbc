// stand-in units for the flush handshakes, each with its own discard source
int                        unit_delay_max = 12;
int                        unit_discard_max = 3;
int                        msi_delay_max = 20;
bit                        units_report = 1;

// a unit that never answers the step of one port: the inputs' flush, the reassembly of the
// port's own output, the completion tracker or the port's table
int                        flush_stall_port = -1;
int                        reasm_stall_port = -1;
int                        tags_stall_port = -1;
int                        answer_stall_port = -1;
// the stalled reassembly finishes within this many cycles of being forced, or never if 0
int                        reasm_force_delay = 0;
int                        force_wait[NUM_PORTS];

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
    foreach (force_wait[i]) force_wait[i] = -1;
    tags_unit.busy = 0;
    for (int s = 0; s < SRC_BACKGROUND; s++) discard_valid[s] <= 1'b0;
  end else begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      automatic bit done;
      automatic bit report;
      automatic wk_discard_e kind;

      flush_unit[i] = step_unit(flush_unit[i], contain.flush_valid, unit_delay_max,
                                unit_discard_max, done, report);
      if (i == flush_stall_port && contain.flush_port == PORT_W'(flush_stall_port)) done = 0;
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
      if (i == reasm_stall_port && contain.reasm_port == PORT_W'(reasm_stall_port)) begin
        if (!contain.reasm_force || reasm_force_delay == 0) force_wait[i] = -1;
        else if (force_wait[i] < 0) force_wait[i] = $urandom_range(1, reasm_force_delay);
        else if (force_wait[i] > 0) force_wait[i]--;
        if (force_wait[i] != 0) done = 0;
      end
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
      if (contain.tags_port == PORT_W'(tags_stall_port)) done = 0;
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
      if (p == answer_stall_port) done = 0;
      answer_done_q[p] <= done;
    end
  end
end

// Data link layer stand-in of each root port. It enters DL_Inactive in the cycle
// after link down, containment or hot reset and reports the tlps left in its replay
// buffer as one count in the cycle after that, as the data link layer does.
int                                   replay_unacked[NUM_ROOT_PORTS];
int                                   replay_reports[NUM_ROOT_PORTS];
logic [NUM_ROOT_PORTS-1:0]            dll_off;
logic [NUM_ROOT_PORTS-1:0]            dll_inactive_q;
logic [NUM_ROOT_PORTS-1:0]            dll_inactive_qq;
logic [NUM_ROOT_PORTS-1:0]            drop_valid;
logic [NUM_ROOT_PORTS-1:0][SEQ_W-1:0] drop_count;

assign dll_off = ~link_up | contain.contained | stat.hot_reset;

for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_dll
  assign replay_drop[p].valid = drop_valid[p];
  assign replay_drop[p].count = drop_count[p];
end

always @(posedge clk) begin
  if (!rst_n) begin
    dll_inactive_q  <= '1;
    dll_inactive_qq <= '1;
    drop_valid      <= '0;
    drop_count      <= '0;
    foreach (replay_unacked[p]) replay_unacked[p] = 0;
  end else begin
    dll_inactive_q  <= dll_off;
    dll_inactive_qq <= dll_inactive_q;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      drop_valid[p] <= 1'b0;
      if (dll_inactive_q[p] && !dll_inactive_qq[p] && replay_unacked[p] != 0) begin
        drop_valid[p] <= 1'b1;
        drop_count[p] <= SEQ_W'(replay_unacked[p]);
        replay_reports[p]++;
        replay_unacked[p] = 0;
      end
    end
  end
end

// DISCARD_REPLAY of a port is final when its sequence ends
logic [NUM_ROOT_PORTS-1:0] seq_active_q;
int                        replay_checked;

always @(posedge clk) begin
  if (!rst_n) begin
    seq_active_q <= '0;
  end else begin
    seq_active_q <= stat.seq_active;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      if (seq_active_q[p] && !stat.seq_active[p]) begin
        replay_checked++;
        check_value($sformatf("port %0d DISCARD_REPLAY at the end of its sequence", p),
                    stat.count[p][DISCARD_REPLAY], model.counts[p][DISCARD_REPLAY]);
      end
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

// sequence monitor, one record per port because the steps of different ports overlap
localparam int MON_FLUSH = 1;
localparam int MON_REASM = 3;
localparam int MON_TAGS = 5;
localparam int MON_ANSWER = 7;
localparam int MON_LOG = 9;

int     sequences_seen;
int     contained_seen;
int     msi_seen;
int     port_contained_seen[NUM_ROOT_PORTS];
int     devsta_seen        [NUM_ROOT_PORTS] [4];
int     port_error_seen    [NUM_ROOT_PORTS];
int     upset_seen         [NUM_ROOT_PORTS];
int     host_error_seen;
int     forces_seen;
longint pending_since      [NUM_ROOT_PORTS];
int     mon_stage          [NUM_ROOT_PORTS];
longint ready_since        [NUM_ROOT_PORTS];
int     overtaken          [NUM_ROOT_PORTS];
longint flush_start        [NUM_ROOT_PORTS];
longint sequence_start     [NUM_ROOT_PORTS];
longint sequence_end       [NUM_ROOT_PORTS];
longint reasm_end          [NUM_ROOT_PORTS];
longint notify_cycle       [NUM_ROOT_PORTS];
bit     notify_prev        [NUM_ROOT_PORTS];
logic   flush_valid_q;
logic   reasm_valid_q;
logic   reasm_force_q;
logic   tags_valid_q;
logic   answer_valid_q;
logic   msi_req_q;
int     flush_port_q;
int     reasm_port_q;
int     tags_port_q;
int     answer_port_q;
int     msi_port_q;
longint step_rise          [5];

// a port takes a step: it was waiting for exactly that step, and no other waiting port has
// been passed over by more than seven others
task automatic take_step(int q, int stage, int index, string name);
  if (q >= NUM_ROOT_PORTS || mon_stage[q] != stage - 1) begin
    fail($sformatf("%s step of port %0d out of order (stage %0d)", name, q,
                   q < NUM_ROOT_PORTS ? mon_stage[q] : -1));
    return;
  end
  for (int r = 0; r < NUM_ROOT_PORTS; r++) begin
    if (r != q && mon_stage[r] == stage - 1 && ready_since[r] >= 0 && cycle - ready_since[r] > 4)
    begin
      overtaken[r]++;
      if (overtaken[r] >= NUM_ROOT_PORTS)
        fail($sformatf("port %0d waiting for the %s step passed over %0d times", r, name,
                       overtaken[r]));
    end
  end
  mon_stage[q] = stage;
  ready_since[q] = -1;
  overtaken[q] = 0;
  step_rise[index] = cycle;
endtask

task automatic end_step(int q, int stage, int bound, int index, string name);
  if (q < NUM_ROOT_PORTS && mon_stage[q] == stage) begin
    mon_stage[q] = stage + 1;
    ready_since[q] = cycle;
  end
  if (cycle - step_rise[index] > bound)
    fail($sformatf("%s step of port %0d held %0d cycles, past its bound of %0d", name, q,
                   cycle - step_rise[index], bound));
endtask

task automatic end_sequence(int q);
  mon_stage[q] = 0;
  ready_since[q] = -1;
  model.running[q] = 0;
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    flush_valid_q  = 1'b0;
    reasm_valid_q  = 1'b0;
    reasm_force_q  = 1'b0;
    tags_valid_q   = 1'b0;
    answer_valid_q = 1'b0;
    msi_req_q      = 1'b0;
    foreach (notify_prev[p]) notify_prev[p] = 0;
    foreach (mon_stage[p]) mon_stage[p] = 0;
    foreach (ready_since[p]) ready_since[p] = -1;
    foreach (overtaken[p]) overtaken[p] = 0;
  end else begin
    if (stat.host_error) host_error_seen++;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      for (int k = 0; k < 4; k++) if (stat.devsta_set[p][k]) devsta_seen[p][k]++;
      if (stat.port_error[p]) port_error_seen[p]++;
      if (upset_seen_now[p][UPSET_CONTAIN]) upset_seen[p]++;
      if (upset_seen_now[p] & ~(NUM_UPSET_GROUPS'(1) << UPSET_CONTAIN))
        fail("upset of another group");
      if (model.pending[p] && pending_since[p] < 0) begin
        pending_since[p] = cycle;
        sequence_start[p] = cycle;
        if (mon_stage[p] == 0) ready_since[p] = cycle;
      end
      if (!model.pending[p]) pending_since[p] = -1;
      if (model.notify[p] && !notify_prev[p]) notify_cycle[p] = cycle;
      notify_prev[p] = model.notify[p];
    end

    // step 2 starts a sequence
    if (contain.flush_valid && !flush_valid_q) begin
      automatic int q = contain.flush_port;
      // a containment that reached the port as its flush ended gets a flush of its own
      automatic
      bit
      again = q < NUM_ROOT_PORTS && mon_stage[q] == MON_LOG - 1 &&
          sequence_end[q] - notify_cycle[q] <= 2;
      sequences_seen++;
      if (again) begin
        end_sequence(q);
        model.pending[q] = 1;
        model.forced[q] = 0;
        model.incomplete[q] = 0;
      end
      if (q >= NUM_ROOT_PORTS || !model.pending[q])
        fail($sformatf("flush of port %0d, which is not waiting", q));
      else if (model.running[q]) fail($sformatf("flush of port %0d during its own sequence", q));
      take_step(q, MON_FLUSH, 0, "flush");
      if (q < NUM_ROOT_PORTS) begin
        model.pending[q] = 0;
        model.running[q] = 1;
        flush_start[q] = cycle;
      end
    end
    if (!contain.flush_valid && flush_valid_q)
      end_step(flush_port_q, MON_FLUSH, CONTAIN_FLUSH_BOUND, 0, "flush");

    // the reassembly step waits for grants issued before the stop to cross
    if (contain.reasm_valid && !reasm_valid_q) begin
      automatic int q = contain.reasm_port;
      take_step(q, MON_REASM, 1, "reassembly");
      if (q < NUM_ROOT_PORTS && cycle - flush_start[q] < SETTLE_CYCLES)
        fail($sformatf("reassembly step %0d cycles in", cycle - flush_start[q]));
    end
    if (contain.reasm_force && !reasm_force_q) forces_seen++;
    if (contain.reasm_force && !contain.reasm_valid) fail("reassembly forced outside its step");
    if (contain.reasm_force && !reasm_force_q && cycle - step_rise[1] != CONTAIN_REASM_FORCE)
      fail($sformatf("reassembly forced %0d cycles into its step", cycle - step_rise[1]));
    if (!contain.reasm_valid && reasm_valid_q) begin
      end_step(reasm_port_q, MON_REASM, CONTAIN_REASM_BOUND, 1, "reassembly");
      if (reasm_port_q < NUM_ROOT_PORTS) reasm_end[reasm_port_q] = cycle;
    end

    if (contain.tags_valid && !tags_valid_q) take_step(contain.tags_port, MON_TAGS, 2, "tags");
    if (!contain.tags_valid && tags_valid_q)
      end_step(tags_port_q, MON_TAGS, CONTAIN_TAGS_BOUND, 2, "tags");

    if (contain.answer_valid && !answer_valid_q)
      take_step(contain.answer_port, MON_ANSWER, 3, "answer");
    if (!contain.answer_valid && answer_valid_q) begin
      automatic int q = answer_port_q;
      end_step(q, MON_ANSWER, CONTAIN_ANSWER_BOUND, 3, "answer");
      if (q < NUM_ROOT_PORTS) begin
        sequence_end[q] = cycle;
        if (cycle - sequence_start[q] > SEQUENCE_BOUND)
          fail($sformatf("sequence of port %0d took %0d cycles", q, cycle - sequence_start[q]));
        if (!model.notify[q]) end_sequence(q);
      end
    end

    // step 5 of a containment
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      if (stat.port_contained[p]) begin
        port_contained_seen[p]++;
        contained_seen++;
        if (mon_stage[p] != MON_LOG - 1 || !model.notify[p])
          fail($sformatf("port %0d contained outside step 5", p));
        for (int k = 0; k < NUM_DISCARD_KINDS; k++) begin
          check_value($sformatf("port %0d discard counter %0d at step 5", p, k), stat.count[p][k],
                      model.counts[p][k]);
        end
      end
    end
    if (stat.msi_req && !msi_req_q) begin
      msi_seen++;
      take_step(stat.msi_port, MON_LOG, 4, "msi");
      if (!stat.port_contained[stat.msi_port]) fail("msi request without PORT_CONTAINED");
    end
    if (!stat.msi_req && msi_req_q && msi_port_q < NUM_ROOT_PORTS) begin
      model.notify[msi_port_q] = 0;
      end_sequence(msi_port_q);
    end

    // step shown while a handshake runs
    if (contain.flush_valid) check_step(contain.flush_port, CONTAIN_FLUSH);
    if (contain.reasm_valid) check_step(contain.reasm_port, CONTAIN_REASM);
    if (contain.tags_valid) check_step(contain.tags_port, CONTAIN_TAGS);
    if (contain.answer_valid) check_step(contain.answer_port, CONTAIN_ANSWER);
    if (stat.msi_req) check_step(stat.msi_port, CONTAIN_LOG);

    flush_valid_q  = contain.flush_valid;
    reasm_valid_q  = contain.reasm_valid;
    reasm_force_q  = contain.reasm_force;
    tags_valid_q   = contain.tags_valid;
    answer_valid_q = contain.answer_valid;
    msi_req_q      = stat.msi_req;
    flush_port_q   = contain.flush_port;
    reasm_port_q   = contain.reasm_port;
    tags_port_q    = contain.tags_port;
    answer_port_q  = contain.answer_port;
    msi_port_q     = stat.msi_port;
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
          stat.seq_active != '0;
    for (int p = 0; p < NUM_ROOT_PORTS; p++)
      busy |= model.pending[p] || model.notify[p] || model.running[p];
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
    observed.forced[p]          = stat.forced[p];
    observed.incomplete[p]      = stat.incomplete[p];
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
