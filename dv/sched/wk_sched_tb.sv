module wk_sched_tb;
  import wk_pkg::*;
  import wk_sched_ref_pkg::*;

  localparam int WEIGHT_MAX = (1 << WEIGHT_W) - 1;
  localparam int INPUT_CELLS = 512;
  localparam int LFSR_COUNT = NUM_PORTS - 1;

  typedef enum int {
    TRAFFIC_NONE,
    TRAFFIC_UNIFORM,
    TRAFFIC_DIAGONAL
  } traffic_e;

  logic clk;
  logic rst_n;
  logic rst_sampled;

  wk_sched_if voq_if[NUM_PORTS] ();
  wk_credit_if credit_if[NUM_PORTS] ();
  wk_xbar_cfg_if xbar_if ();
  logic [PORT_W-1:0] grant_count;

  wk_sched dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .voq        (voq_if),
      .credit     (credit_if),
      .xbar       (xbar_if),
      .grant_count(grant_count)
  );

  // driven and observed per port
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] weight_drive;
  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need_drive;
  wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0]               avail_drive;
  logic       [NUM_PORTS-1:0]                                pool_ok_drive;
  logic       [NUM_PORTS-1:0]                                blocked_drive;
  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need_set;
  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               second_drive;
  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               second_set;
  logic       [NUM_PORTS-1:0]                                pool_two_drive;
  logic       [NUM_PORTS-1:0]                                pool_two_set;
  logic       [NUM_PORTS-1:0]                                grant_two_seen;
  wk_need_t   [NUM_PORTS-1:0]                                rsv_second_seen;
  wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0]               avail_set;
  logic       [NUM_PORTS-1:0]                                pool_ok_set;
  logic       [NUM_PORTS-1:0]                                blocked_set;
  logic                                                      rst_request;
  logic       [NUM_PORTS-1:0]                                grant_valid_seen;
  logic       [NUM_PORTS-1:0][     PORT_W-1:0]               grant_out_seen;
  logic       [NUM_PORTS-1:0][    PHASE_W-1:0]               phase_seen;
  logic       [NUM_PORTS-1:0]                                rsv_valid_seen;
  logic       [NUM_PORTS-1:0][     PORT_W-1:0]               rsv_src_seen;
  wk_need_t   [NUM_PORTS-1:0]                                rsv_need_seen;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign voq_if[i].weight = weight_drive[i];
    assign voq_if[i].need = need_drive[i];
    assign voq_if[i].need_second = second_drive[i];
    assign grant_two_seen[i] = voq_if[i].grant_two;
    assign grant_valid_seen[i] = voq_if[i].grant_valid;
    assign grant_out_seen[i] = voq_if[i].grant_out;
    assign phase_seen[i] = voq_if[i].phase;

    assign credit_if[i].avail = avail_drive[i];
    assign credit_if[i].pool_ok = pool_ok_drive[i];
    assign credit_if[i].pool_two = pool_two_drive[i];
    assign credit_if[i].blocked = blocked_drive[i];
    assign credit_if[i].held = blocked_drive[i];
    assign credit_if[i].peer_np = avail_drive[i][CLS_NP];
    assign credit_if[i].mps = MPS_512;
    assign credit_if[i].claim_valid = '0;
    assign credit_if[i].claim_src = '0;
    assign credit_if[i].claim_req = '0;
    assign rsv_valid_seen[i] = credit_if[i].rsv_valid;
    assign rsv_src_seen[i] = credit_if[i].rsv_src;
    assign rsv_need_seen[i] = credit_if[i].rsv_need;
    assign rsv_second_seen[i] = credit_if[i].rsv_need_second;
  end

  `include "wk_sched_chk_bind.svh"

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) rst_sampled <= rst_n;

  // run state
  string test_name;
  int slot;
  int errors;
  longint cycle;
  longint cycle_limit;
  longint unsigned random_state;

  function automatic void error(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d slot %0d: %s", cycle, slot, message);
  endfunction

  function automatic longint unsigned next_random();
    longint unsigned value;
    random_state += 64'h9E37_79B9_7F4A_7C15;
    value = random_state;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  function automatic int uniform(input int range);
    return int'(next_random() % 64'(range));
  endfunction

  function automatic bit chance(input real probability);
    return real'(next_random() >> 11) / 9007199254740992.0 < probability;
  endfunction

  // voq occupancy model
  int count[NUM_PORTS][NUM_PORTS];
  int pending[NUM_PORTS][NUM_PORTS];
  bit zero_mask[NUM_PORTS][NUM_PORTS];
  traffic_e traffic;
  real load;
  bit refill;
  int slot_arrival[NUM_PORTS];
  int slot_grant[NUM_PORTS];

  // grant log
  typedef struct {
    int slot;
    int input_port;
    int target;
    bit two;
  } grant_event_t;

  grant_event_t grant_log[$];

  // reference model state
  int phase_model;
  bit model_live;
  match_t model_prev;
  match_t model_random;
  match_t model_slot;
  match_t model_grant;
  bit model_two[NUM_PORTS];
  weights_t model_used;
  wk_need_t [NUM_PORTS-1:0][NUM_PORTS-1:0] need_sampled;
  wk_need_t [NUM_PORTS-1:0][NUM_PORTS-1:0] second_sampled;
  longint granted_two;
  longint dropped_for_credit;
  longint granted_cont;
  longint model_slots;

  // stage a of the reference, this timeslot's and the one before
  typedef struct {
    bit       valid;
    weights_t weight;
    match_t   estimate;
    match_t   merged;
    perms_t   perm;
    perms_t   draws;
  } stage_t;

  stage_t stage_now;
  stage_t stage_before;

  // recording
  int record_file;
  longint occupancy_sum;
  int occupancy_peak;

  function automatic void drive_weights();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (zero_mask[i][j]) weight_drive[i][j] = '0;
        else if (count[i][j] > WEIGHT_MAX) weight_drive[i][j] = WEIGHT_W'(WEIGHT_MAX);
        else weight_drive[i][j] = WEIGHT_W'(count[i][j]);
      end
    end
  endfunction

  function automatic void weights_now(output weights_t weight);
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) weight[i][j] = int'(weight_drive[i][j]);
    end
  endfunction

  function automatic bit credits_fit(input logic [HDR_CREDIT_W-1:0] hdr,
                                     input logic [DATA_CREDIT_W-1:0] data,
                                     input wk_credit_t credit);
    return (credit.hdr_inf || hdr <= credit.hdr) && (credit.data_inf || data <= credit.data);
  endfunction

  function automatic bit pair_valid(input int i, input int j);
    bit credit_ok;
    case (need_drive[i][j].cls)
      CLS_P, CLS_NP, CLS_CPL: begin
        credit_ok = credits_fit(need_drive[i][j].hdr, need_drive[i][j].data,
                                avail_drive[j][need_drive[i][j].cls]);
      end
      default: credit_ok = 0;
    endcase
    if (!need_drive[i][j].cont && !credit_ok && weight_drive[i][j] != 0) dropped_for_credit++;
    return weight_drive[i][j] != 0 && pool_ok_drive[j] && !blocked_drive[j] && !blocked_drive[i] &&
        (need_drive[i][j].cont || credit_ok);
  endfunction

  // a second cell of the same class, with the credits of both and two pool cells
  function automatic bit pair_two(input int i, input int j);
    wk_need_t first;
    wk_need_t second;
    wk_credit_t credit;
    int hdr;
    int data;
    first  = need_drive[i][j];
    second = second_drive[i][j];
    if (!second.valid || second.cls != first.cls || first.cls == wk_class_e'(3)) return 0;
    if (weight_drive[i][j] < 2 || !pool_two_drive[j]) return 0;
    hdr = (first.cont ? 0 : int'(first.hdr)) + (second.cont ? 0 : int'(second.hdr));
    data = (first.cont ? 0 : int'(first.data)) + (second.cont ? 0 : int'(second.data));
    credit = avail_drive[j][first.cls];
    return (credit.hdr_inf || hdr <= int'(credit.hdr)) &&
        (credit.data_inf || data <= int'(credit.data));
  endfunction

  function automatic void arrivals();
    for (int i = 0; i < NUM_PORTS; i++) begin
      slot_arrival[i] = NONE;
      if (traffic != TRAFFIC_NONE && chance(load)) begin
        if (traffic == TRAFFIC_UNIFORM) slot_arrival[i] = uniform(NUM_PORTS);
        else slot_arrival[i] = uniform(3) == 0 ? i : (i + 1) % NUM_PORTS;
        count[i][slot_arrival[i]]++;
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        count[i][j] += pending[i][j];
        pending[i][j] = 0;
      end
    end
  endfunction

  // dut against the model, in the grant cycle
  function automatic void compare_slot();
    int expected_weight;
    expected_weight = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      int seen;
      seen = dut.match_valid[i] ? int'(dut.match_out[i]) : NONE;
      if (seen != model_slot[i]) begin
        error($sformatf("input %0d matched to %0d, model %0d", i, seen, model_slot[i]));
      end
      if (model_slot[i] != NONE) expected_weight += model_used[i][model_slot[i]];
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (int'(dut.used_weight[i][j]) != model_used[i][j]) begin
          error(
              $sformatf(
              "weight (%0d,%0d) used %0d, model %0d", i, j, dut.used_weight[i][j], model_used[i][j]
              ));
        end
      end
    end
    if (int'(dut.match_weight) != expected_weight) begin
      error($sformatf("matched weight %0d, model %0d", dut.match_weight, expected_weight));
    end

    begin
      int granted;
      granted = 0;
      for (int i = 0; i < NUM_PORTS; i++) if (model_grant[i] != NONE) granted++;
      if (int'(grant_count) != granted)
        error($sformatf("grant count %0d, model %0d", grant_count, granted));
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      int seen;
      seen = grant_valid_seen[i] ? int'(grant_out_seen[i]) : NONE;
      if (seen != model_grant[i]) begin
        error($sformatf("input %0d granted %0d, model %0d", i, seen, model_grant[i]));
      end
      if (grant_two_seen[i] != model_two[i]) begin
        error($sformatf(
              "input %0d two-cell grant %0d, model %0d", i, grant_two_seen[i], model_two[i]));
      end
    end

    for (int j = 0; j < NUM_PORTS; j++) begin
      int input_port;
      input_port = NONE;
      for (int i = 0; i < NUM_PORTS; i++) if (model_grant[i] == j) input_port = i;
      if (xbar_if.sel_valid[j] != (input_port != NONE) || rsv_valid_seen[j] != (input_port != NONE)) begin
        error($sformatf("output %0d selection or reservation valid wrong", j));
      end else if (input_port != NONE) begin
        if (int'(xbar_if.sel_src[j]) != input_port || int'(rsv_src_seen[j]) != input_port) begin
          error($sformatf("output %0d input_port %0d, model %0d", j, xbar_if.sel_src[j], input_port
                ));
        end
        if (rsv_need_seen[j] != need_sampled[input_port][j]) begin
          error($sformatf(
                "output %0d reserved need %h, sampled %h",
                j,
                rsv_need_seen[j],
                need_sampled[input_port][j]
                ));
        end
        if (rsv_second_seen[j] != (model_two[input_port] ? second_sampled[input_port][j] : '0)) begin
          error($sformatf(
                "output %0d reserved second need %h, model two %0d, sampled %h",
                j,
                rsv_second_seen[j],
                model_two[input_port],
                second_sampled[input_port][j]
                ));
        end
        if (need_sampled[input_port][j].cont) granted_cont++;
        if (model_two[input_port]) granted_two++;
      end
    end
  endfunction

  function automatic void model_step();
    weights_t weight;
    perms_t   perm;
    match_t   next_random_match;
    match_t   next_slot;
    match_t   merged;

    weights_now(weight);
    for (int k = 0; k < ITERATIONS; k++) begin
      match_t order;
      for (int i = 0; i < NUM_PORTS; i++) begin
        perm[k][i] = int'(dut.perm[k][i]);
        order[i]   = perm[k][i];
      end
      if (!is_permutation(order)) error($sformatf("permutation %0d is not a permutation", k));
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        model_used[i][j] = weight[i][j];
        if (model_grant[i] == j && weight[i][j] > 0) model_used[i][j] = weight[i][j] - 1;
        if (model_grant[i] == j && model_two[i] && model_used[i][j] > 0) model_used[i][j]--;
      end
    end
    merge_fill(model_prev, model_random, model_used, slot % NUM_PORTS, merged, next_slot);
    stage_before = stage_now;
    stage_now.valid = 1;
    stage_now.weight = model_used;
    stage_now.estimate = model_random;
    stage_now.merged = merged;
    stage_now.perm = perm;
    retain(perm, model_used, model_random, merged, next_random_match, stage_now.draws);
    model_slot   = next_slot;
    model_prev   = next_slot;
    model_random = next_random_match;
    model_slots++;
  endfunction

  function automatic void restart_model();
    slot = 0;
    model_live = 1;
    stage_now.valid = 0;
    stage_before.valid = 0;
    clear_match(model_prev);
    clear_match(model_random);
    clear_match(model_slot);
    clear_match(model_grant);
    for (int i = 0; i < NUM_PORTS; i++) begin
      model_two[i] = 0;
      for (int j = 0; j < NUM_PORTS; j++) model_used[i][j] = 0;
    end
  endfunction

  function automatic void check_idle();
    if (grant_valid_seen != '0 || xbar_if.sel_valid != '0 || rsv_valid_seen != '0) begin
      error("grant, selection or reservation during reset");
    end
  endfunction

  function automatic void record_slot();
    string line;
    if (record_file == 0) return;
    line = $sformatf("%0d", slot);
    for (int i = 0; i < NUM_PORTS; i++) line = {line, $sformatf(" %0d", slot_arrival[i])};
    for (int i = 0; i < NUM_PORTS; i++) line = {line, $sformatf(" %0d", slot_grant[i])};
    for (int i = 0; i < NUM_PORTS; i++) begin
      line = {line, $sformatf(" %0d", dut.match_valid[i] ? int'(dut.match_out[i]) : NONE)};
    end
    line = {line, $sformatf(" %0d", dut.match_weight)};
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) line = {line, $sformatf(" %0d", dut.used_weight[i][j])};
    end
    $fdisplay(record_file, "%s", line);
  endfunction

  // one cycle at the falling edge, in the order the contract gives
  function automatic void bench_cycle();
    rst_n = rst_request;
    need_drive = need_set;
    avail_drive = avail_set;
    pool_ok_drive = pool_ok_set;
    second_drive = second_set;
    pool_two_drive = pool_two_set;
    blocked_drive = blocked_set;
    cycle++;
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);

    if (!rst_sampled) begin
      check_idle();
      phase_model = 0;
      if (!rst_n) begin
        model_live = 0;
        drive_weights();
        return;
      end
      restart_model();
    end else begin
      phase_model = (phase_model + 1) % 4;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (int'(phase_seen[i]) != phase_model) begin
        error($sformatf("phase %0d at input %0d, expected %0d", phase_seen[i], i, phase_model));
      end
    end
    if (!rst_n) begin
      model_live = 0;
      drive_weights();
      return;
    end

    if (phase_model == 0) begin
      if (model_live) compare_slot();

      for (int i = 0; i < NUM_PORTS; i++) begin
        slot_grant[i] = NONE;
        if (!grant_valid_seen[i]) continue;
        slot_grant[i] = int'(grant_out_seen[i]);
        grant_log.push_back('{slot, i, slot_grant[i], grant_two_seen[i]});
        if (count[i][slot_grant[i]] <= int'(grant_two_seen[i])) begin
          error($sformatf(
                "grant of %0d cells to voq (%0d,%0d) holding %0d",
                1 + grant_two_seen[i],
                i,
                slot_grant[i],
                count[i][slot_grant[i]]
                ));
        end
      end

      arrivals();
      drive_weights();
      if (model_live) model_step();

      for (int i = 0; i < NUM_PORTS; i++) begin
        if (slot_grant[i] == NONE) continue;
        count[i][slot_grant[i]]--;
        if (refill) pending[i][slot_grant[i]]++;
        if (grant_two_seen[i] && count[i][slot_grant[i]] > 0) begin
          count[i][slot_grant[i]]--;
          if (refill) pending[i][slot_grant[i]]++;
        end
      end
      record_slot();
      slot++;
    end else begin
      drive_weights();
    end

    if (phase_model == 3) begin
      int total;
      total = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        int input_total;
        input_total = 0;
        for (int j = 0; j < NUM_PORTS; j++) input_total += count[i][j];
        if (input_total > occupancy_peak) occupancy_peak = input_total;
        total += input_total;
      end
      occupancy_sum += longint'(total);

      need_sampled   = need_drive;
      second_sampled = second_drive;
      for (int i = 0; i < NUM_PORTS; i++) begin
        model_grant[i] = NONE;
        model_two[i]   = 0;
        if (model_slot[i] != NONE && pair_valid(i, model_slot[i])) begin
          model_grant[i] = model_slot[i];
          model_two[i]   = pair_two(i, model_slot[i]);
        end
      end
    end
  endfunction

  // stage a draws against the reference, one iteration per cycle
  longint draws_checked;
  longint zero_rows_seen;
  longint full_ties_seen;
  longint emptied_seen;
  longint heavier_checked;
  int heavier_input;
  int lighter_input;
  int heavier_output;

  function automatic bit full_tie(input stage_t stage);
    int value;
    value = draw_weight(stage.weight, stage.estimate, 0, 0);
    if (value == 0) return 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (draw_weight(stage.weight, stage.estimate, i, j) != value) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void check_draw();
    int iteration;
    stage_t stage;
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] edges;

    // iteration 4 is drawn in phase 0 of the next timeslot
    iteration = (int'(dut.phase) + ITERATIONS - 1) % ITERATIONS;
    stage = iteration == ITERATIONS - 1 ? stage_before : stage_now;
    if (!stage.valid) return;
    edges = dut.u_iter.edges;
    draws_checked++;

    for (int i = 0; i < NUM_PORTS; i++) begin
      int seen;
      bit zero_row;
      seen = NONE;
      for (int j = 0; j < NUM_PORTS; j++) if (edges[i][j]) seen = j;
      if ($countones(edges[i]) > 1 || seen != stage.draws[iteration][i]) begin
        error($sformatf(
              "iteration %0d: input %0d drew %b, model %0d",
              iteration + 1,
              i,
              edges[i],
              stage.draws[iteration][i]
              ));
      end

      zero_row = 1;
      for (int j = 0; j < NUM_PORTS; j++) if (stage.weight[i][j] != 0) zero_row = 0;
      if (zero_row) begin
        zero_rows_seen++;
        if (edges[i] != '0)
          error($sformatf("iteration %0d drew input %0d of zero weights", iteration + 1, i));
      end
    end

    if (iteration == 0 && full_tie(stage)) begin
      full_ties_seen++;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (!edges[i][stage.perm[0][i]]) begin
          error($sformatf("full tie: input %0d did not draw output %0d", i, stage.perm[0][i]));
        end
      end
    end

    // one cell left that the merged S(t-1) takes
    if (iteration > 0) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        int j;
        j = stage.merged[i];
        if (j == NONE || draw_weight(
                stage.weight, stage.merged, i, j
            ) != 0 || stage.weight[i][j] == 0) begin
          continue;
        end
        if (!dut.u_iter.in_marked[i] && !dut.u_iter.out_marked[j]) emptied_seen++;
        if (edges[i][j]) begin
          error($sformatf(
                "iteration %0d drew edge (%0d,%0d) that S(t-1) empties", iteration + 1, i, j));
        end
      end
    end

    if (iteration == 0 && heavier_input != NONE) begin
      heavier_checked++;
      if (!edges[heavier_input][heavier_output] || edges[lighter_input][heavier_output]) begin
        error($sformatf(
              "output %0d granted %b, heavier request from input %0d",
              heavier_output,
              {
                edges[8][heavier_output],
                edges[7][heavier_output],
                edges[6][heavier_output],
                edges[5][heavier_output],
                edges[4][heavier_output],
                edges[3][heavier_output],
                edges[2][heavier_output],
                edges[1][heavier_output],
                edges[0][heavier_output]
              },
              heavier_input
              ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && model_live) check_draw();
  end

  event cycle_done;

  // the clock leaves its random initial value at time zero, which is no cycle
  always @(negedge clk) begin
    if ($time != 0) begin
      bench_cycle();
      ->cycle_done;
    end
  end

  // test actions after an event apply from the next cycle on
  task automatic run_cycles(input int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  // returns right after the phase-0 cycle of the n-th next timeslot
  task automatic run_slots(input int slots);
    int target;
    target = slot + slots;
    while (slot < target) run_cycles(1);
  endtask

  task automatic reset_dut(input int cycles);
    rst_request = 1'b0;
    run_cycles(cycles);
    rst_request = 1'b1;
    run_cycles(1);
  endtask

  function automatic void clear_traffic();
    traffic = TRAFFIC_NONE;
    refill  = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        count[i][j] = 0;
        pending[i][j] = 0;
        zero_mask[i][j] = 0;
      end
    end
  endfunction

  function automatic void open_credits();
    for (int j = 0; j < NUM_PORTS; j++) begin
      pool_ok_set[j]  = 1'b1;
      pool_two_set[j] = 1'b1;
      blocked_set[j]  = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) avail_set[j][c] = '{1'b1, '0, 1'b1, '0};
      for (int i = 0; i < NUM_PORTS; i++) begin
        need_set[i][j]   = '{1'b1, 1'b0, CLS_P, 8'd1, 12'd4};
        second_set[i][j] = '0;
      end
    end
  endfunction

  function automatic int grants_since(input int first_slot);
    int total;
    total = 0;
    foreach (grant_log[k]) if (grant_log[k].slot >= first_slot) total++;
    return total;
  endfunction

  function automatic bit voqs_empty();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) if (count[i][j] != 0) return 0;
    end
    return 1;
  endfunction

  // cells put in pending enter in the next timeslot, whose grants follow one slot later
  task automatic expect_serial(input int input_port, input int cells[NUM_PORTS],
                               input string label);
    int arrival;
    int total;
    int served  [NUM_PORTS];

    run_slots(1 + uniform(9));
    if (!voqs_empty()) error($sformatf("%s: voqs not empty start_count the trial", label));
    total = 0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      pending[input_port][j] = cells[j];
      total += cells[j];
      served[j] = 0;
    end
    arrival = slot;
    run_slots(total + 3);

    if (grants_since(arrival) != total) begin
      error($sformatf("%s: %0d grants for %0d cells", label, grants_since(arrival), total));
    end
    foreach (grant_log[k]) begin
      if (grant_log[k].slot < arrival) continue;
      if (grant_log[k].input_port != input_port)
        error($sformatf("%s: grant to input %0d", label, grant_log[k].input_port));
      else if (grant_log[k].slot > arrival + total) begin
        error($sformatf(
              "%s: grant in slot %0d, cells entered in slot %0d", label, grant_log[k].slot, arrival
              ));
      end else served[grant_log[k].target]++;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (served[j] != cells[j])
        error($sformatf("%s: voq %0d served %0d of %0d", label, j, served[j], cells[j]));
    end
  endtask

  // tests
  task automatic test_stale_regrant();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 200; trial++) begin
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[0] = 1;
      cells[1] = 1;
      expect_serial(0, cells, $sformatf("trial %0d", trial));
    end
  endtask

  task automatic test_single_input();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 300; trial++) begin
      int input_port;
      int first;
      int second;
      input_port = uniform(NUM_PORTS);
      first = uniform(NUM_PORTS);
      second = (first + 1 + uniform(NUM_PORTS - 1)) % NUM_PORTS;
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[first]  = 1;
      cells[second] = 1;
      if (trial >= 150) begin
        cells[first] += uniform(3);
        cells[uniform(NUM_PORTS)] += 1;
      end
      expect_serial(input_port, cells, $sformatf("trial %0d", trial));
    end
  endtask

  task automatic test_single_edge();
    int cells[NUM_PORTS];
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int k = 0; k < NUM_PORTS; k++) cells[k] = 0;
        cells[j] = 3;
        expect_serial(i, cells, $sformatf("edge (%0d,%0d)", i, j));
      end
    end
  endtask

  task automatic test_zero_weights();
    run_slots(2000);
    if (grant_log.size() != 0) error($sformatf("%0d grants without weight", grant_log.size()));
  endtask

  task automatic test_ties();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) pending[i][j] = uniform(4) == 0 ? 0 : 4;
    end
    refill = 1;
    run_slots(3000);
    $display("tied cycles %0d, equal edge pairs %0d", ref_tied_cycles, ref_equal_edges);
    if (ref_tied_cycles == 0) error("no tied cycle reached the merge");
    if (ref_equal_edges == 0) error("no equal weights reached the retention test");
  endtask

  task automatic expect_held(input string label);
    int start_count;
    start_count = grant_log.size();
    run_slots(3);
    if (grant_log.size() != start_count)
      error($sformatf("%s: granted while the pair was invalid", label));
  endtask

  task automatic expect_released(input string label);
    int start_count;
    start_count = slot;
    run_slots(4);
    if (grants_since(start_count) != 1)
      error($sformatf("%s: %0d grants after release", label, grants_since(start_count)));
    clear_traffic();
    open_credits();
  endtask

  task automatic test_revalidate();
    for (int trial = 0; trial < 120; trial++) begin
      int input_port;
      int target;
      int kind;
      string label;
      input_port = uniform(NUM_PORTS);
      target = uniform(NUM_PORTS);
      kind = trial % 6;
      run_slots(1 + uniform(5));
      pending[input_port][target] = 1;
      run_slots(1);
      case (kind)
        0: zero_mask[input_port][target] = 1;
        1: pool_ok_set[target] = 1'b0;
        2: blocked_set[target] = 1'b1;
        3: blocked_set[input_port] = 1'b1;
        4: begin
          need_set[input_port][target].hdr = 8'd5;
          avail_set[target][CLS_P] = '{1'b0, 8'd4, 1'b1, '0};
        end
        default: begin
          need_set[input_port][target].data = 12'd40;
          avail_set[target][CLS_P] = '{1'b1, '0, 1'b0, 12'd39};
        end
      endcase
      label = $sformatf("trial %0d kind %0d pair (%0d,%0d)", trial, kind, input_port, target);
      expect_held(label);
      case (kind)
        0: zero_mask[input_port][target] = 0;
        1: pool_ok_set[target] = 1'b1;
        2: blocked_set[target] = 1'b0;
        3: blocked_set[input_port] = 1'b0;
        4: need_set[input_port][target].cont = 1'b1;
        default: avail_set[target][CLS_P].data = 12'd40;
      endcase
      expect_released(label);
    end
  endtask

  function automatic void random_credits();
    for (int j = 0; j < NUM_PORTS; j++) begin
      pool_ok_set[j] = chance(0.95);
      blocked_set[j] = chance(0.02);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        avail_set[j][c].hdr_inf = chance(0.3);
        avail_set[j][c].hdr = HDR_CREDIT_W'(uniform(5));
        avail_set[j][c].data_inf = chance(0.3);
        avail_set[j][c].data = DATA_CREDIT_W'(uniform(64));
      end
      pool_two_set[j] = pool_ok_set[j] && chance(0.9);
      for (int i = 0; i < NUM_PORTS; i++) begin
        need_set[i][j].valid = 1'b1;
        need_set[i][j].cont = chance(0.2);
        need_set[i][j].cls = wk_class_e'(uniform(3));
        need_set[i][j].hdr = HDR_CREDIT_W'(uniform(4));
        need_set[i][j].data = DATA_CREDIT_W'(uniform(48));
        second_set[i][j] = '0;
        if (chance(0.5)) begin
          second_set[i][j].valid = 1'b1;
          second_set[i][j].cont  = chance(0.4);
          second_set[i][j].cls   = chance(0.9) ? need_set[i][j].cls : wk_class_e'(uniform(3));
          second_set[i][j].hdr   = second_set[i][j].cont ? '0 : HDR_CREDIT_W'(uniform(3));
          second_set[i][j].data  = second_set[i][j].cont ? '0 : DATA_CREDIT_W'(uniform(32));
        end
      end
    end
  endfunction

  // needs and credits change in phase 1, the head holds from phase 3 to phase 0
  task automatic test_reservation();
    traffic = TRAFFIC_UNIFORM;
    load = 0.7;
    for (int n = 0; n < 4000; n++) begin
      run_slots(1);
      random_credits();
    end
    $display("grants dropped for credits %0d, continuation grants %0d, two-cell grants %0d",
             dropped_for_credit, granted_cont, granted_two);
    if (dropped_for_credit == 0) error("no grant was dropped for credits");
    if (granted_cont == 0) error("no continuation cell was granted");
    if (granted_two == 0) error("no two-cell grant was issued");
  endtask

  task automatic test_random();
    traffic = TRAFFIC_UNIFORM;
    for (int n = 0; n < 200; n++) begin
      load = 0.1 * (1 + uniform(10));
      traffic = chance(0.5) ? TRAFFIC_UNIFORM : TRAFFIC_DIAGONAL;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) zero_mask[i][j] = chance(0.03);
      end
      if (chance(0.3)) random_credits();
      else open_credits();
      run_cycles(1 + uniform(3));
      run_slots(100);
    end
  endtask

  // cells of one input, served by the given number of grants in as many timeslots
  task automatic expect_grants(input int input_port, input int cells[NUM_PORTS], input int grants,
                               input string label);
    int arrival;
    int served  [NUM_PORTS];

    run_slots(1 + uniform(9));
    if (!voqs_empty()) error($sformatf("%s: voqs not empty at the start of the trial", label));
    for (int j = 0; j < NUM_PORTS; j++) begin
      pending[input_port][j] = cells[j];
      served[j] = 0;
    end
    arrival = slot;
    run_slots(grants + 4);

    if (grants_since(arrival) != grants) begin
      error($sformatf("%s: %0d grants, expected %0d", label, grants_since(arrival), grants));
    end
    foreach (grant_log[k]) begin
      if (grant_log[k].slot < arrival) continue;
      if (grant_log[k].input_port != input_port) begin
        error($sformatf("%s: grant to input %0d", label, grant_log[k].input_port));
      end else if (grant_log[k].slot > arrival + grants) begin
        error($sformatf(
              "%s: grant in slot %0d, cells entered in slot %0d", label, grant_log[k].slot, arrival
              ));
      end else begin
        served[grant_log[k].target] += 1 + int'(grant_log[k].two);
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (served[j] != cells[j])
        error($sformatf("%s: voq %0d served %0d of %0d cells", label, j, served[j], cells[j]));
    end
  endtask

  function automatic int last_two_count(input int first_slot);
    int total;
    total = 0;
    foreach (grant_log[k]) if (grant_log[k].slot >= first_slot && grant_log[k].two) total++;
    return total;
  endfunction

  // both cells of one tlp, the second a continuation that needs no credits
  task automatic test_two_cell_tlp();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 100; trial++) begin
      int input_port;
      int target;
      int start_slot;
      input_port = uniform(NUM_PORTS);
      target = uniform(NUM_PORTS);
      open_credits();
      avail_set[target][CLS_P] = '{1'b0, 8'd1, 1'b0, 12'd8};
      need_set[input_port][target] = '{1'b1, 1'b0, CLS_P, 8'd1, 12'd8};
      second_set[input_port][target] = '{1'b1, 1'b1, CLS_P, 8'd0, 12'd0};
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[target] = 2;
      start_slot = slot;
      expect_grants(input_port, cells, 1, $sformatf("trial %0d", trial));
      if (last_two_count(start_slot) != 1) error($sformatf("trial %0d: no two-cell grant", trial));
    end
  endtask

  // the next cell of the sub-queue starts a tlp whose credits fit with the first
  task automatic test_two_cell_next();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 100; trial++) begin
      int input_port;
      int target;
      int start_slot;
      wk_class_e cls;
      input_port = uniform(NUM_PORTS);
      target = uniform(NUM_PORTS);
      cls = wk_class_e'(uniform(3));
      open_credits();
      avail_set[target][cls] = '{1'b0, 8'd2, 1'b0, 12'd12};
      need_set[input_port][target] = '{1'b1, trial % 2 == 1, cls, 8'd1, 12'd8};
      second_set[input_port][target] = '{1'b1, 1'b0, cls, 8'd1, 12'd4};
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[target] = 2;
      start_slot = slot;
      expect_grants(input_port, cells, 1, $sformatf("trial %0d", trial));
      if (last_two_count(start_slot) != 1) error($sformatf("trial %0d: no two-cell grant", trial));
    end
  endtask

  // the second cell's credits do not fit with the first, so it stays for the next grant
  task automatic test_two_cell_stays();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 100; trial++) begin
      int input_port;
      int target;
      int start_slot;
      int kind;
      input_port = uniform(NUM_PORTS);
      target = uniform(NUM_PORTS);
      kind = trial % 4;
      open_credits();
      need_set[input_port][target]   = '{1'b1, 1'b0, CLS_NP, 8'd1, 12'd8};
      second_set[input_port][target] = '{1'b1, 1'b0, CLS_NP, 8'd1, 12'd4};
      case (kind)
        0: avail_set[target][CLS_NP] = '{1'b0, 8'd2, 1'b0, 12'd11};
        1: avail_set[target][CLS_NP] = '{1'b0, 8'd1, 1'b0, 12'd12};
        2: pool_two_set[target] = 1'b0;
        default: second_set[input_port][target].cls = CLS_CPL;
      endcase
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[target] = 2;
      start_slot = slot;
      expect_grants(input_port, cells, 2, $sformatf("trial %0d kind %0d", trial, kind));
      if (last_two_count(start_slot) != 0) begin
        error($sformatf("trial %0d kind %0d: second cell moved without room", trial, kind));
      end
    end
  endtask

  // One-cell tlps of 20 and 36 bytes (one and two data credits) queued in one
  // voq move two per grant while the credits of both fit, and one per grant
  // once the pair no longer fits.
  task automatic test_two_cell_mix();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 100; trial++) begin
      int input_port;
      int target;
      int start_slot;
      bit narrow;
      input_port = uniform(NUM_PORTS);
      target = uniform(NUM_PORTS);
      narrow = trial % 2 == 1;
      open_credits();
      avail_set[target][CLS_P] = narrow ? '{1'b0, 8'd64, 1'b0, 12'd2} : '{1'b0, 8'd64, 1'b0, 12'd3};
      need_set[input_port][target] = '{1'b1, 1'b0, CLS_P, 8'd1, 12'd1};
      second_set[input_port][target] = '{1'b1, 1'b0, CLS_P, 8'd1, 12'd2};
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[target] = 8;
      start_slot = slot;
      expect_grants(input_port, cells, narrow ? 8 : 4, $sformatf("trial %0d", trial));
      if (last_two_count(start_slot) != (narrow ? 0 : 4)) begin
        error($sformatf("trial %0d: %0d two-cell grants", trial, last_two_count(start_slot)));
      end
    end
  endtask

  // stage b nets out both cells of a grant, so an emptied voq is not kept in the merge
  task automatic test_two_cell_weights();
    int cells[NUM_PORTS];
    for (int trial = 0; trial < 200; trial++) begin
      int input_port;
      int first;
      int second;
      input_port = uniform(NUM_PORTS);
      first = uniform(NUM_PORTS);
      second = (first + 1 + uniform(NUM_PORTS - 1)) % NUM_PORTS;
      open_credits();
      second_set[input_port][first] = '{1'b1, 1'b1, CLS_P, 8'd0, 12'd0};
      for (int j = 0; j < NUM_PORTS; j++) cells[j] = 0;
      cells[first]  = 2;
      cells[second] = 1;
      expect_grants(input_port, cells, 2, $sformatf("trial %0d", trial));
    end
  endtask

  logic [31:0] lfsr_reset_state[LFSR_COUNT];

  function automatic logic [31:0] lfsr_state(input int index);
    case (index)
      0: return 32'(dut.u_perm.g_source[0].state);
      1: return 32'(dut.u_perm.g_source[1].state);
      2: return 32'(dut.u_perm.g_source[2].state);
      3: return 32'(dut.u_perm.g_source[3].state);
      4: return 32'(dut.u_perm.g_source[4].state);
      5: return 32'(dut.u_perm.g_source[5].state);
      6: return 32'(dut.u_perm.g_source[6].state);
      default: return 32'(dut.u_perm.g_source[7].state);
    endcase
  endfunction

  task automatic force_lfsr(input int index, input bit hold);
    case (index)
      0:
      if (hold) force dut.u_perm.g_source[0].u_lfsr.state = '0;
      else release dut.u_perm.g_source[0].u_lfsr.state;
      1:
      if (hold) force dut.u_perm.g_source[1].u_lfsr.state = '0;
      else release dut.u_perm.g_source[1].u_lfsr.state;
      2:
      if (hold) force dut.u_perm.g_source[2].u_lfsr.state = '0;
      else release dut.u_perm.g_source[2].u_lfsr.state;
      3:
      if (hold) force dut.u_perm.g_source[3].u_lfsr.state = '0;
      else release dut.u_perm.g_source[3].u_lfsr.state;
      4:
      if (hold) force dut.u_perm.g_source[4].u_lfsr.state = '0;
      else release dut.u_perm.g_source[4].u_lfsr.state;
      5:
      if (hold) force dut.u_perm.g_source[5].u_lfsr.state = '0;
      else release dut.u_perm.g_source[5].u_lfsr.state;
      6:
      if (hold) force dut.u_perm.g_source[6].u_lfsr.state = '0;
      else release dut.u_perm.g_source[6].u_lfsr.state;
      default:
      if (hold) force dut.u_perm.g_source[7].u_lfsr.state = '0;
      else release dut.u_perm.g_source[7].u_lfsr.state;
    endcase
  endtask

  // the register is held at zero over one clock edge, then left to its guard
  task automatic test_lfsr_reseed();
    traffic = TRAFFIC_UNIFORM;
    load = 0.6;
    run_slots(50);
    for (int index = 0; index < LFSR_COUNT; index++) begin
      run_cycles(1 + uniform(7));
      force_lfsr(index, 1);
      run_cycles(1);
      if (lfsr_state(index) != 0) error($sformatf("lfsr %0d not held at zero", index));
      force_lfsr(index, 0);
      run_cycles(1);
      if (lfsr_state(index) != lfsr_reset_state[index]) begin
        error($sformatf(
              "lfsr %0d reloaded %h, reset value %h",
              index,
              lfsr_state(
                  index
              ),
              lfsr_reset_state[index]
              ));
      end
      run_slots(200);
      if (lfsr_state(index) == 0) error($sformatf("lfsr %0d stuck at zero", index));
    end
  endtask

  task automatic test_perm_uniform();
    int position_count[NUM_PORTS][NUM_PORTS];
    int pair_count[NUM_PORTS][NUM_PORTS];
    int samples;
    int previous;
    real position_chi;
    real pair_chi;
    real expected;

    samples = 90000;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        position_count[i][j] = 0;
        pair_count[i][j] = 0;
      end
    end
    previous = NONE;
    for (int n = 0; n < samples; n++) begin
      match_t order;
      run_cycles(1);
      for (int i = 0; i < NUM_PORTS; i++) order[i] = int'(dut.u_perm.stage[NUM_PORTS-2][i]);
      if (!is_permutation(order)) error("generator output is not a permutation");
      for (int i = 0; i < NUM_PORTS; i++) position_count[i][order[i]]++;
      if (previous != NONE) pair_count[previous][order[0]]++;
      previous = order[0];
    end

    position_chi = 0.0;
    pair_chi = 0.0;
    expected = real'(samples) / NUM_PORTS;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        position_chi += (position_count[i][j] - expected) ** 2 / expected;
        pair_chi += (pair_count[i][j] - (samples - 1) / 81.0) ** 2 / ((samples - 1) / 81.0);
      end
    end
    $display("position chi-square %0.1f (72 dof), successive pair chi-square %0.1f (80 dof)",
             position_chi, pair_chi);
    if (position_chi > 130.0) error("positions are not uniform");
    if (pair_chi > 140.0) error("successive permutations are correlated");
  endtask

  task automatic test_reset_mid();
    traffic = TRAFFIC_UNIFORM;
    load = 0.8;
    for (int trial = 0; trial < 6; trial++) begin
      run_slots(300 + uniform(100));
      run_cycles(uniform(4));
      reset_dut(1 + uniform(4));
    end
    run_slots(300);
    if (grants_since(0) == 0) error("no grants");
  endtask

  // Every weight equal after a timeslot of zero weights, so that M(t-1) is
  // empty and takes nothing off. Odd trials use weights of 7 and above, whose
  // draw weights saturate to a tie. No grant is issued.
  task automatic test_full_tie();
    for (int j = 0; j < NUM_PORTS; j++) blocked_set[j] = 1'b1;
    for (int trial = 0; trial < 60; trial++) begin
      clear_traffic();
      run_slots(3);
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          count[i][j] = trial % 2 == 0 ? 1 + trial % 7 : 7 + uniform(1100);
        end
      end
      run_slots(4);
    end
    $display("full ties drawn %0d", full_ties_seen);
    if (full_ties_seen < 60)
      error($sformatf("only %0d full ties reached iteration 1", full_ties_seen));
  endtask

  // one input at a time keeps only zero weights while the others carry traffic
  task automatic test_zero_input();
    traffic = TRAFFIC_UNIFORM;
    load = 0.9;
    for (int trial = 0; trial < 2 * NUM_PORTS; trial++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) zero_mask[i][j] = i == trial % NUM_PORTS;
      end
      run_slots(100);
    end
    $display("rows of zero weights seen %0d", zero_rows_seen);
    if (zero_rows_seen < 1000) error($sformatf("only %0d rows of zero weights", zero_rows_seen));
  endtask

  // two inputs request one output with different weights and no grant is issued
  task automatic test_heavier_request();
    for (int j = 0; j < NUM_PORTS; j++) blocked_set[j] = 1'b1;
    for (int trial = 0; trial < 100; trial++) begin
      int target;
      int first;
      int second;
      int light;
      int heavy;
      target = uniform(NUM_PORTS);
      first  = uniform(NUM_PORTS);
      second = (first + 1 + uniform(NUM_PORTS - 1)) % NUM_PORTS;
      // two apart, because M(t-1) may have taken a cell off the heavier edge
      light  = 2 + uniform(3);
      heavy  = trial % 4 == 0 ? 7 + uniform(1200) : light + 2 + uniform(6 - light);
      clear_traffic();
      count[first][target]  = heavy;
      count[second][target] = light;
      run_slots(2);
      heavier_input  = first;
      lighter_input  = second;
      heavier_output = target;
      run_slots(8);
      heavier_input = NONE;
    end
    $display("heavier requests checked %0d", heavier_checked);
    if (heavier_checked < 700)
      error($sformatf("only %0d heavier requests checked", heavier_checked));
  endtask

  // edges whose last cell the merged S(t-1) takes, at high and moderate load
  task automatic test_emptied_edge();
    traffic = TRAFFIC_UNIFORM;
    load = 0.9;
    run_slots(2000);
    load = 0.6;
    run_slots(2000);
    $display("emptied edges between unmarked ports %0d", emptied_seen);
    if (emptied_seen < 100)
      error($sformatf("only %0d emptied edges reached the draw", emptied_seen));
  endtask

  // a permutation of voqs held above the 10-bit weight, a few light cells
  // elsewhere, and every heavy voq granted in every timeslot
  task automatic test_saturation();
    for (int trial = 0; trial < 4; trial++) begin
      int start_slot;
      int served;
      clear_traffic();
      open_credits();
      run_slots(3);
      for (int i = 0; i < NUM_PORTS; i++) pending[i][(i+trial)%NUM_PORTS] = 1100 + uniform(10);
      for (int n = 0; n < 5; n++) begin
        int source;
        int target;
        source = uniform(NUM_PORTS);
        target = uniform(NUM_PORTS);
        pending[source][target] += 1;
      end
      run_slots(1);
      start_slot = slot + 2;
      run_slots(40);
      served = 0;
      foreach (grant_log[k]) begin
        if (grant_log[k].slot >= start_slot &&
            grant_log[k].target == (grant_log[k].input_port + trial) % NUM_PORTS) begin
          served++;
        end
      end
      if (served < NUM_PORTS * (slot - start_slot)) begin
        error($sformatf(
              "trial %0d: %0d heavy grants in %0d timeslots", trial, served, slot - start_slot));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (weight_drive[i][(i+trial)%NUM_PORTS] != WEIGHT_W'(WEIGHT_MAX)) begin
          error($sformatf(
                "trial %0d: voq (%0d,%0d) left the saturation", trial, i, (i + trial) % NUM_PORTS));
        end
      end
    end
  endtask

  task automatic test_perf(input traffic_e kind);
    int slots;
    string path;
    if (!$value$plusargs("slots=%d", slots)) slots = 100000;
    if ($value$plusargs("record=%s", path)) begin
      record_file = $fopen(path, "w");
      if (record_file == 0) $fatal(1, "cannot open %s", path);
    end
    traffic = kind;
    load = 0.9;
    occupancy_sum = 0;
    occupancy_peak = 0;

    // every voq of two cells or more offers its next cell, which needs no credits
    if ($test$plusargs("two")) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) second_set[i][j] = '{1'b1, 1'b1, CLS_P, 8'd0, 12'd0};
      end
    end
    run_slots(slots);
    if (record_file != 0) $fclose(record_file);
    $display("timeslots %0d, mean occupancy %0.2f cells, peak input occupancy %0d cells", slots,
             real'(occupancy_sum) / slots, occupancy_peak);
    $display("two-cell grants %0d", granted_two);
    if (occupancy_peak > INPUT_CELLS) error("an input held more than its store");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    slot = 0;
    phase_model = 0;
    model_live = 0;
    record_file = 0;
    dropped_for_credit = 0;
    granted_cont = 0;
    granted_two = 0;
    model_slots = 0;
    draws_checked = 0;
    zero_rows_seen = 0;
    full_ties_seen = 0;
    emptied_seen = 0;
    heavier_checked = 0;
    heavier_input = NONE;
    lighter_input = NONE;
    heavier_output = NONE;
    occupancy_sum = 0;
    occupancy_peak = 0;
    load = 0.0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "zero_weights";
    if (!$value$plusargs("seed=%d", random_state)) random_state = 64'd1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 1_000_000;
    clear_traffic();
    open_credits();
    for (int i = 0; i < NUM_PORTS; i++) slot_arrival[i] = NONE;
    rst_request = 1'b0;
    rst_n = 1'b0;

    reset_dut(4);
    for (int index = 0; index < LFSR_COUNT; index++) lfsr_reset_state[index] = lfsr_state(index);

    case (test_name)
      "stale_regrant": test_stale_regrant();
      "single_input": test_single_input();
      "single_edge": test_single_edge();
      "zero_weights": test_zero_weights();
      "ties": test_ties();
      "revalidate": test_revalidate();
      "reservation": test_reservation();
      "random": test_random();
      "lfsr_reseed": test_lfsr_reseed();
      "perm_uniform": test_perm_uniform();
      "reset_mid": test_reset_mid();
      "two_cell_tlp": test_two_cell_tlp();
      "two_cell_next": test_two_cell_next();
      "two_cell_stays": test_two_cell_stays();
      "two_cell_weights": test_two_cell_weights();
      "two_cell_mix": test_two_cell_mix();
      "full_tie": test_full_tie();
      "zero_input": test_zero_input();
      "heavier_request": test_heavier_request();
      "emptied_edge": test_emptied_edge();
      "saturation": test_saturation();
      "perf_uniform": test_perf(TRAFFIC_UNIFORM);
      "perf_diagonal": test_perf(TRAFFIC_DIAGONAL);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    run_slots(2);
    $display("%s: %0d timeslots and %0d draws checked against the model, %0d grants", test_name,
             model_slots, draws_checked, grant_log.size());
    if (model_slots == 0 || draws_checked == 0) error("the model checked nothing");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
