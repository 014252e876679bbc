module wk_tracker_tb;
  import wk_pkg::*;
  import wk_tracker_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  string  test_name;

  wk_tag_if tag_bus ();
  wk_depart_if depart ();
  wk_blk_cfg_if blk ();
  wk_contain_if contain ();
  wk_err_if err[NUM_ROOT_PORTS] ();
  wk_upset_if upset ();

  logic [NUM_ROOT_PORTS-1:0][NUM_ERR-1:0] err_pulse;
  logic [NUM_ROOT_PORTS-1:0]              err_hdr_valid;

  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_err
    assign err_pulse[port]     = err[port].event_pulse;
    assign err_hdr_valid[port] = err[port].hdr_valid;
  end

  wk_cpl_tracker dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .tag    (tag_bus),
      .depart (depart),
      .blk    (blk),
      .contain(contain),
      .err    (err),
      .upset  (upset)
  );

  `include "wk_cpl_tracker_chk_bind.svh"
  `include "wk_cpl_tracker_cover_bind.svh"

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

  // unused inputs of the unit
  assign contain.contained   = '0;
  assign contain.blocked     = '0;
  assign contain.flush_valid = 1'b0;
  assign contain.flush_port  = '0;
  assign contain.reasm_valid = 1'b0;
  assign contain.reasm_port  = '0;
  assign blk.claim_wait      = '0;
  assign blk.stall_limit     = '0;
  assign blk.scrub_enable    = 1'b0;

  // requests queued for the bridge side, each presented no earlier than its cycle
  typedef struct {
    longint at;
    bit     is_config;
    bit     is_write;
    int     port;
    int     byte_count;
    int     lower_addr;
    int     ctx;
  } alloc_req_t;

  typedef struct {
    longint at;
    cpl_t   cpl;
  } lookup_req_t;

  typedef struct {
    longint at;
    int     tag;
  } depart_req_t;

  alloc_req_t               alloc_queue       [$];
  lookup_req_t              lookup_queue      [$];
  depart_req_t              depart_queue      [$];
  depart_req_t              enter_queue       [$];
  depart_req_t              drop_queue        [$];
  int                       end_ready_percent;
  bit                       purge_request = 1'b0;
  bit                       input8_empty = 1'b0;
  logic                     tags_valid;
  logic        [PORT_W-1:0] tags_port;

  assign contain.tags_valid = tags_valid;
  assign contain.tags_port  = tags_port;

  // lookups are kept in order of their cycle
  task automatic queue_lookup(longint at, cpl_t cpl);
    lookup_req_t request;
    int position;
    request.at  = at;
    request.cpl = cpl;
    position    = lookup_queue.size();
    while (position > 0 && lookup_queue[position-1].at > at) position--;
    lookup_queue.insert(position, request);
  endtask

  task automatic queue_alloc(longint at, bit is_config, bit is_write, int port, int byte_count,
                             int lower_addr, int ctx);
    alloc_req_t request;
    request.at         = at;
    request.is_config  = is_config;
    request.is_write   = is_write;
    request.port       = port;
    request.byte_count = byte_count;
    request.lower_addr = lower_addr;
    request.ctx        = ctx;
    alloc_queue.push_back(request);
  endtask

  // bridge side drivers, a step after the falling edge so that tests acting on the edge go first
  always @(negedge clk) begin
    #1;
    tag_bus.alloc_valid  = 1'b0;
    tag_bus.lookup_valid = 1'b0;
    depart.check         = 1'b0;
    depart.purge         = 1'b0;
    depart.empty         = input8_empty;
    tag_bus.enter_valid  = 1'b0;
    tag_bus.drop_valid   = 1'b0;
    if (rst_n && purge_request) begin
      depart.purge  = 1'b1;
      purge_request = 1'b0;
    end
    if (rst_n && enter_queue.size() > 0 && enter_queue[0].at <= cycle) begin
      depart_req_t request;
      request             = enter_queue.pop_front();
      tag_bus.enter_valid = 1'b1;
      tag_bus.enter_index = TAG_INDEX_W'(request.tag);
    end
    if (rst_n && drop_queue.size() > 0 && drop_queue[0].at <= cycle) begin
      depart_req_t request;
      request            = drop_queue.pop_front();
      tag_bus.drop_valid = 1'b1;
      tag_bus.drop_tag   = TAG_W'(request.tag);
    end
    if (rst_n && depart_queue.size() > 0 && depart_queue[0].at <= cycle) begin
      depart_req_t request;
      request      = depart_queue.pop_front();
      depart.check = 1'b1;
      depart.tag   = TAG_W'(request.tag);
    end
    tag_bus.end_ready = ($urandom_range(99) < end_ready_percent);
    if (rst_n && alloc_queue.size() > 0 && alloc_queue[0].at <= cycle && tag_bus.alloc_ready) begin
      alloc_req_t request;
      request                  = alloc_queue.pop_front();
      tag_bus.alloc_valid      = 1'b1;
      tag_bus.alloc_config     = request.is_config;
      tag_bus.alloc_write      = request.is_write;
      tag_bus.alloc_port       = PORT_W'(request.port);
      tag_bus.alloc_byte_count = BYTE_COUNT_W'(request.byte_count);
      tag_bus.alloc_lower_addr = 7'(request.lower_addr);
      tag_bus.alloc_ctx        = 8'(request.ctx);
    end
    if (rst_n && lookup_queue.size() > 0 && lookup_queue[0].at <= cycle &&
        tag_bus.lookup_ready) begin
      lookup_req_t request;
      request                     = lookup_queue.pop_front();
      tag_bus.lookup_valid        = 1'b1;
      tag_bus.lookup_tag          = TAG_W'(request.cpl.tag);
      tag_bus.lookup_requester_id = 16'(request.cpl.requester_id);
      tag_bus.lookup_completer_id = 16'h0100;
      tag_bus.lookup_port         = PORT_W'(request.cpl.port);
      tag_bus.lookup_status       = 3'(request.cpl.status);
      tag_bus.lookup_poisoned     = request.cpl.poisoned;
      tag_bus.lookup_byte_count   = BYTE_COUNT_W'(request.cpl.byte_count);
      tag_bus.lookup_lower_addr   = 7'(request.cpl.lower_addr);
      tag_bus.lookup_length       = LEN_W'(request.cpl.length);
    end
  end

  // monitor state
  tracker_model model;
  typedef struct {
    longint at;
    cpl_t   cpl;
  } in_flight_t;

  in_flight_t in_flight[$];

  typedef struct {
    longint at;
    int     tag;
    bit     is_config;
    bit     is_write;
    int     port;
    int     byte_count;
    int     lower_addr;
  } grant_t;

  grant_t                                     grant_log        [$];
  logic   [  NUM_ROOT_PORTS-1:0][NUM_ERR-1:0] expected_err;
  logic   [NUM_UPSET_GROUPS-1:0]              expected_upset   [longint];
  int                                         tag_of_ctx       [int];
  longint                                     granted_at_ctx   [int];
  longint                                     end_at_ctx       [int];
  bit                                         end_timeout_ctx  [int];
  longint                                     final_at_ctx     [int];
  longint                                     depart_at_tag    [int];
  bit                                         depart_live_tag  [int];
  int                                         results_seen;
  int                                         ends_seen;
  int                                         grants_seen;
  bit                                         tags_valid_q;
  bit                                         tags_done_seen;
  longint                                     tags_rise_at;
  longint                                     tags_rise_stalls;
  int                                         tags_due_index   [$];
  longint                                     tags_due_grant   [$];
  logic   [                15:0]              prescale_q;
  longint                                     purge_at;
  longint                                     purge_stalls;
  int                                         purge_due_index  [$];
  longint                                     purge_due_grant  [$];
  int                                         drop_due_index   [$];
  longint                                     drop_due_grant   [$];
  longint                                     drop_due_at      [$];
  longint                                     drop_due_stalls  [$];

  task automatic monitor_reset();
    model.reset();
    in_flight.delete();
    expected_err   = '0;
    tags_valid_q   = 1'b0;
    tags_done_seen = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_reset();
    end else begin
      string message;
      logic [NUM_ROOT_PORTS-1:0][NUM_ERR-1:0] next_err;
      logic [NUM_UPSET_GROUPS-1:0] want_upset;
      next_err = '0;

      // error pulses and disagreements due in this cycle
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        if (err_pulse[port] !== expected_err[port]) begin
          fail($sformatf(
               "port %0d error pulses %h, expected %h", port, err_pulse[port], expected_err[port]));
        end
        if (err_hdr_valid[port] !== 1'b0) fail("header valid raised by the tracker");
      end
      want_upset = expected_upset.exists(cycle) ? expected_upset[cycle] : '0;
      if (upset.disagree !== want_upset) begin
        fail($sformatf("disagreement %b, expected %b", upset.disagree, want_upset));
      end

      // input 8 reinitialized, and every request queued in it must end within a pass
      if (depart.purge) begin
        purge_at = cycle;
        purge_stalls = model.stalls;
        purge_due_index.delete();
        purge_due_grant.delete();
        for (int index = 0; index < NUM_TAGS; index++) begin
          if (model.tags[index].busy && model.tags[index].queued) begin
            purge_due_index.push_back(index);
            purge_due_grant.push_back(model.tags[index].granted_at);
          end
        end
        model.purge();
      end
      if (purge_due_index.size() != 0 &&
          cycle - purge_at > TAGS_DONE_CYCLES + model.stalls - purge_stalls) begin
        foreach (purge_due_index[due]) begin
          automatic int index = purge_due_index[due];
          if (model.tags[index].busy && model.tags[index].granted_at == purge_due_grant[due]) begin
            fail($sformatf("tag %0d queued in input 8 still in use %0d cycles after the purge",
                           index, cycle - purge_at));
          end
        end
        purge_due_index.delete();
      end

      if (depart.empty) model.release_queued();

      // a request dropped before it entered input 8 must end within a pass
      if (tag_bus.drop_valid) begin
        int index;
        index = int'(tag_bus.drop_tag) % NUM_TAGS;
        if (model.tags[index].busy && model.tags[index].gen == int'(tag_bus.drop_tag) / NUM_TAGS)
        begin
          drop_due_index.push_back(index);
          drop_due_grant.push_back(model.tags[index].granted_at);
          drop_due_at.push_back(cycle);
          drop_due_stalls.push_back(model.stalls);
        end
        message = model.drop(int'(tag_bus.drop_tag));
        if (message != "") fail(message);
      end
      while (drop_due_index.size() != 0 &&
             cycle - drop_due_at[0] > TAGS_DONE_CYCLES + model.stalls - drop_due_stalls[0]) begin
        automatic int index = drop_due_index.pop_front();
        automatic longint granted = drop_due_grant.pop_front();
        automatic longint dropped = drop_due_at.pop_front();
        void'(drop_due_stalls.pop_front());
        if (model.tags[index].busy && model.tags[index].granted_at == granted) begin
          fail($sformatf(
               "tag %0d still in use %0d cycles after its request was dropped",
               index,
               cycle - dropped
               ));
        end
      end

      if (depart.check) begin
        int index;
        bit ending;
        index  = int'(depart.tag) % NUM_TAGS;
        ending = tag_bus.end_valid && int'(tag_bus.end_tag) % NUM_TAGS == index;
        if (tag_bus.result_valid && tag_bus.result_match && tag_bus.result_final &&
            in_flight.size() > 0 && in_flight[0].cpl.tag % NUM_TAGS == index) begin
          ending = 1'b1;
        end
        message = model.depart(int'(depart.tag), depart.live, ending);
        if (message != "") fail(message);
        depart_at_tag[int'(depart.tag)]   = cycle;
        depart_live_tag[int'(depart.tag)] = depart.live;
      end
      if (tag_bus.enter_valid) begin
        message = model.enter(int'(tag_bus.enter_index));
        if (message != "") fail(message);
      end
      if (contain.tags_valid) model.flush(int'(contain.tags_port));

      if (blk.prescale != prescale_q) model.prescale_changed();
      if (tag_bus.result_valid || !tag_bus.end_ready) model.stalls++;

      // grants
      if (tag_bus.alloc_valid && tag_bus.alloc_ready) begin
        message = model.grant(
          cycle,
          int'(tag_bus.alloc_tag),
          tag_bus.alloc_config,
          tag_bus.alloc_write,
          int'(tag_bus.alloc_port),
          int'(tag_bus.alloc_byte_count),
          int'(tag_bus.alloc_lower_addr),
          int'(tag_bus.alloc_ctx),
          int'(blk.prescale),
          int'(blk.cpl_timeout)
        );
        if (message != "") fail(message);
        tag_of_ctx[int'(tag_bus.alloc_ctx)] = int'(tag_bus.alloc_tag);
        granted_at_ctx[int'(tag_bus.alloc_ctx)] = cycle;
        grant_log.push_back('{cycle, int'(tag_bus.alloc_tag), tag_bus.alloc_config,
                            tag_bus.alloc_write, int'(tag_bus.alloc_port),
                            int'(tag_bus.alloc_byte_count), int'(tag_bus.alloc_lower_addr)});
        grants_seen++;
      end

      // results, each of the lookup three cycles before
      if (tag_bus.result_valid) begin
        in_flight_t lookup;
        if (in_flight.size() == 0 || in_flight[0].at != cycle - RESULT_LATENCY) begin
          fail("result without a lookup three cycles before");
        end else begin
          int index;
          lookup = in_flight.pop_front();
          index  = lookup.cpl.tag % NUM_TAGS;
          if (tag_bus.result_match && tag_bus.result_final) begin
            final_at_ctx[model.tags[index].ctx] = cycle;
          end
          message = model.result(
            lookup.cpl,
            lookup.at,
            tag_bus.result_match,
            tag_bus.result_final,
            tag_bus.result_error,
            tag_bus.result_config,
            tag_bus.result_write,
            int'(tag_bus.result_ctx)
          );
          if (message != "") fail(message);
          if (!tag_bus.result_match && lookup.cpl.port < NUM_ROOT_PORTS) begin
            next_err[lookup.cpl.port][ERR_UNEXPECTED_CPL] = 1'b1;
          end
        end
        results_seen++;
      end

      // end events
      if (tag_bus.end_valid) begin
        int ctx;
        ctx = int'(tag_bus.end_ctx);
        message = model.end_event(
          cycle,
          int'(tag_bus.end_tag),
          tag_bus.end_timeout,
          int'(tag_bus.end_port),
          tag_bus.end_config,
          tag_bus.end_write,
          ctx,
          contain.tags_valid,
          int'(tags_port)
        );
        if (message != "") fail(message);
        end_at_ctx[ctx] = cycle;
        end_timeout_ctx[ctx] = tag_bus.end_timeout;
        if (tag_bus.end_timeout && int'(tag_bus.end_port) < NUM_ROOT_PORTS) begin
          next_err[tag_bus.end_port][ERR_CPL_TIMEOUT] = 1'b1;
        end
        ends_seen++;
      end

      if (tag_bus.lookup_valid && tag_bus.lookup_ready) begin
        in_flight_t lookup;
        lookup.at = cycle;
        lookup.cpl.tag = int'(tag_bus.lookup_tag);
        lookup.cpl.requester_id = int'(tag_bus.lookup_requester_id);
        lookup.cpl.port = int'(tag_bus.lookup_port);
        lookup.cpl.status = int'(tag_bus.lookup_status);
        lookup.cpl.poisoned = tag_bus.lookup_poisoned;
        lookup.cpl.byte_count = int'(tag_bus.lookup_byte_count);
        lookup.cpl.lower_addr = int'(tag_bus.lookup_lower_addr);
        lookup.cpl.length = int'(tag_bus.lookup_length);
        in_flight.push_back(lookup);
      end

      // containment step, every tag of the port granted by the rise must be ended at done
      if (contain.tags_valid && !tags_valid_q) begin
        tags_rise_at = cycle;
        tags_rise_stalls = model.stalls;
        tags_done_seen = 1'b0;
        tags_due_index.delete();
        tags_due_grant.delete();
        for (int index = 0; index < NUM_TAGS; index++) begin
          if (model.tags[index].busy && model.tags[index].port == int'(contain.tags_port)) begin
            tags_due_index.push_back(index);
            tags_due_grant.push_back(model.tags[index].granted_at);
          end
        end
      end
      // a pass that never ends would otherwise run into the watchdog millions of cycles later
      if (contain.tags_valid && !contain.tags_done && !tags_done_seen &&
          cycle - tags_rise_at > TAGS_DONE_CYCLES + model.stalls - tags_rise_stalls) begin
        fail($sformatf("no tags_done %0d cycles after tags_valid", cycle - tags_rise_at));
        $fatal(1, "%s failed with %0d errors", test_name, errors);
      end
      if (contain.tags_done && !tags_done_seen) begin
        tags_done_seen = 1'b1;
        if (cycle - tags_rise_at > TAGS_DONE_CYCLES + model.stalls - tags_rise_stalls) begin
          fail($sformatf("tags_done %0d cycles after tags_valid", cycle - tags_rise_at));
        end
        foreach (tags_due_index[due]) begin
          automatic int index = tags_due_index[due];
          if (model.tags[index].busy && model.tags[index].granted_at == tags_due_grant[due]) begin
            fail($sformatf("tag %0d of the contained port still in use at tags_done", index));
          end
        end
      end
      tags_valid_q = contain.tags_valid;

      message = model.overdue(cycle);
      if (message != "") fail(message);
      expected_err = next_err;
    end
    prescale_q <= blk.prescale;
  end

  // upset injection by hierarchical reference, one copy of one register
  typedef enum int {
    UPSET_AT_PRESCALER,
    UPSET_AT_TICKS,
    UPSET_AT_SWEEP_CTRL,
    UPSET_AT_SWEEP_VISIT,
    UPSET_AT_SWEEP_CANDIDATE,
    UPSET_AT_PICK,
    UPSET_AT_STAMP,
    UPSET_AT_STATE,
    UPSET_AT_QUEUED
  } upset_site_e;

  event                       flip_event;
  upset_site_e                flip_site;
  int                         flip_tag;
  int                         flip_copy;
  int                         flip_bit;
  logic        [NUM_TAGS-1:0] stamp_agree;
  logic        [NUM_TAGS-1:0] state_agree;
  logic        [NUM_TAGS-1:0] queued_agree;

  for (genvar index = 0; index < NUM_TAGS; index++) begin : g_probe
    always @(flip_event) begin
      if (flip_tag == index && flip_site == UPSET_AT_STAMP) begin
        case (flip_copy)
          0: dut.u_store.g_tag[index].u_stamp.copy_a[flip_bit] ^= 1'b1;
          1: dut.u_store.g_tag[index].u_stamp.copy_b[flip_bit] ^= 1'b1;
          default: dut.u_store.g_tag[index].u_stamp.copy_c[flip_bit] ^= 1'b1;
        endcase
      end
      if (flip_tag == index && flip_site == UPSET_AT_STATE) begin
        case (flip_copy)
          0: dut.u_store.g_tag[index].u_state.copy_a[flip_bit] ^= 1'b1;
          1: dut.u_store.g_tag[index].u_state.copy_b[flip_bit] ^= 1'b1;
          default: dut.u_store.g_tag[index].u_state.copy_c[flip_bit] ^= 1'b1;
        endcase
      end
      if (flip_tag == index && flip_site == UPSET_AT_QUEUED) begin
        case (flip_copy)
          0: dut.u_store.g_tag[index].u_queued.copy_a[flip_bit] ^= 1'b1;
          1: dut.u_store.g_tag[index].u_queued.copy_b[flip_bit] ^= 1'b1;
          default: dut.u_store.g_tag[index].u_queued.copy_c[flip_bit] ^= 1'b1;
        endcase
      end
    end

    assign stamp_agree[index] =
        dut.u_store.g_tag[index].u_stamp.copy_a == dut.u_store.g_tag[index].u_stamp.copy_b &&
        dut.u_store.g_tag[index].u_stamp.copy_b == dut.u_store.g_tag[index].u_stamp.copy_c;
    assign state_agree[index] =
        dut.u_store.g_tag[index].u_state.copy_a == dut.u_store.g_tag[index].u_state.copy_b &&
        dut.u_store.g_tag[index].u_state.copy_b == dut.u_store.g_tag[index].u_state.copy_c;
    assign queued_agree[index] =
        dut.u_store.g_tag[index].u_queued.copy_a == dut.u_store.g_tag[index].u_queued.copy_b &&
        dut.u_store.g_tag[index].u_queued.copy_b == dut.u_store.g_tag[index].u_queued.copy_c;
  end

  function automatic int site_width(upset_site_e site);
    case (site)
      UPSET_AT_PRESCALER: return $bits(dut.u_time.u_prescaler.copy_a);
      UPSET_AT_TICKS: return $bits(dut.u_time.u_ticks.copy_a);
      UPSET_AT_SWEEP_CTRL: return $bits(dut.u_sweep.u_ctrl.copy_a);
      UPSET_AT_SWEEP_VISIT: return $bits(dut.u_sweep.u_visit.copy_a);
      UPSET_AT_SWEEP_CANDIDATE: return $bits(dut.u_sweep.u_candidate.copy_a);
      UPSET_AT_PICK: return $bits(dut.u_pick.copy_a);
      UPSET_AT_STAMP: return $bits(dut.u_store.g_tag[0].u_stamp.copy_a);
      UPSET_AT_QUEUED: return $bits(dut.u_store.g_tag[0].u_queued.copy_a);
      default: return $bits(dut.u_store.g_tag[0].u_state.copy_a);
    endcase
  endfunction

  function automatic wk_upset_e site_group(upset_site_e site);
    case (site)
      UPSET_AT_PRESCALER: return UPSET_PRESCALER;
      UPSET_AT_STAMP: return UPSET_EXPIRY_STAMP;
      UPSET_AT_STATE, UPSET_AT_PICK, UPSET_AT_QUEUED: return UPSET_TAG_STATE;
      default: return UPSET_TIME_BASE;
    endcase
  endfunction

  function automatic bit site_agrees(upset_site_e site, int index);
    case (site)
      UPSET_AT_PRESCALER:
      return dut.u_time.u_prescaler.copy_a == dut.u_time.u_prescaler.copy_b &&
          dut.u_time.u_prescaler.copy_b == dut.u_time.u_prescaler.copy_c;
      UPSET_AT_TICKS:
      return dut.u_time.u_ticks.copy_a == dut.u_time.u_ticks.copy_b &&
          dut.u_time.u_ticks.copy_b == dut.u_time.u_ticks.copy_c;
      UPSET_AT_SWEEP_CTRL:
      return dut.u_sweep.u_ctrl.copy_a == dut.u_sweep.u_ctrl.copy_b &&
          dut.u_sweep.u_ctrl.copy_b == dut.u_sweep.u_ctrl.copy_c;
      UPSET_AT_SWEEP_VISIT:
      return dut.u_sweep.u_visit.copy_a == dut.u_sweep.u_visit.copy_b &&
          dut.u_sweep.u_visit.copy_b == dut.u_sweep.u_visit.copy_c;
      UPSET_AT_SWEEP_CANDIDATE:
      return dut.u_sweep.u_candidate.copy_a == dut.u_sweep.u_candidate.copy_b &&
          dut.u_sweep.u_candidate.copy_b == dut.u_sweep.u_candidate.copy_c;
      UPSET_AT_PICK:
      return dut.u_pick.copy_a == dut.u_pick.copy_b && dut.u_pick.copy_b == dut.u_pick.copy_c;
      UPSET_AT_STAMP: return stamp_agree[index];
      UPSET_AT_QUEUED: return queued_agree[index];
      default: return state_agree[index];
    endcase
  endfunction

  // called at a falling edge, with the flip reported and repaired at the next rising edge
  task automatic inject(upset_site_e site, int index, int copy, int bit_index);
    flip_site = site;
    flip_tag  = index;
    flip_copy = copy;
    flip_bit  = bit_index;
    case (site)
      UPSET_AT_PRESCALER: begin
        case (copy)
          0: dut.u_time.u_prescaler.copy_a[bit_index] ^= 1'b1;
          1: dut.u_time.u_prescaler.copy_b[bit_index] ^= 1'b1;
          default: dut.u_time.u_prescaler.copy_c[bit_index] ^= 1'b1;
        endcase
      end
      UPSET_AT_TICKS: begin
        case (copy)
          0: dut.u_time.u_ticks.copy_a[bit_index] ^= 1'b1;
          1: dut.u_time.u_ticks.copy_b[bit_index] ^= 1'b1;
          default: dut.u_time.u_ticks.copy_c[bit_index] ^= 1'b1;
        endcase
      end
      UPSET_AT_SWEEP_CTRL: begin
        case (copy)
          0: dut.u_sweep.u_ctrl.copy_a[bit_index] ^= 1'b1;
          1: dut.u_sweep.u_ctrl.copy_b[bit_index] ^= 1'b1;
          default: dut.u_sweep.u_ctrl.copy_c[bit_index] ^= 1'b1;
        endcase
      end
      UPSET_AT_SWEEP_VISIT: begin
        case (copy)
          0: dut.u_sweep.u_visit.copy_a[bit_index] ^= 1'b1;
          1: dut.u_sweep.u_visit.copy_b[bit_index] ^= 1'b1;
          default: dut.u_sweep.u_visit.copy_c[bit_index] ^= 1'b1;
        endcase
      end
      UPSET_AT_SWEEP_CANDIDATE: begin
        case (copy)
          0: dut.u_sweep.u_candidate.copy_a[bit_index] ^= 1'b1;
          1: dut.u_sweep.u_candidate.copy_b[bit_index] ^= 1'b1;
          default: dut.u_sweep.u_candidate.copy_c[bit_index] ^= 1'b1;
        endcase
      end
      UPSET_AT_PICK: begin
        case (copy)
          0: dut.u_pick.copy_a[bit_index] ^= 1'b1;
          1: dut.u_pick.copy_b[bit_index] ^= 1'b1;
          default: dut.u_pick.copy_c[bit_index] ^= 1'b1;
        endcase
      end
      default: begin
        ->flip_event;
      end
    endcase
    #0;
    if (site_agrees(site, index)) fail($sformatf("upset at site %0d did not take", site));
    expected_upset[cycle+1] = expected_upset.exists(cycle + 1) ? expected_upset[cycle+1] |
        (1 << site_group(site)) : NUM_UPSET_GROUPS'(1 << site_group(site));
    @(negedge clk);
    if (!site_agrees(site, index)) fail($sformatf("copy at site %0d not resynchronized", site));
  endtask

  // reset with every bridge-side queue emptied
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    alloc_queue.delete();
    lookup_queue.delete();
    depart_queue.delete();
    enter_queue.delete();
    drop_queue.delete();
    drop_due_index.delete();
    drop_due_grant.delete();
    drop_due_at.delete();
    drop_due_stalls.delete();
    tags_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic configure(int prescale, int timeout);
    blk.prescale    = 16'(prescale);
    blk.cpl_timeout = 24'(timeout);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_queues();
    while (alloc_queue.size() > 0 || lookup_queue.size() > 0 || depart_queue.size() > 0 ||
           enter_queue.size() > 0 || drop_queue.size() > 0) begin
      @(negedge clk);
    end
  endtask

  task automatic queue_depart(longint at, int tag);
    depart_req_t request;
    int position;
    request.at  = at;
    request.tag = tag;
    position    = depart_queue.size();
    while (position > 0 && depart_queue[position-1].at > at) position--;
    depart_queue.insert(position, request);
  endtask

  // one request granted at once, returning its tag
  task automatic grant_now(bit is_config, bit is_write, int port, int byte_count, int lower_addr,
                           int ctx, output int tag);
    queue_alloc(cycle, is_config, is_write, port, byte_count, lower_addr, ctx);
    wait_queues();
    tag = tag_of_ctx[ctx];
  endtask

  function automatic cpl_t completion(int tag, int port, int byte_count, int lower_addr,
                                      int length);
    cpl_t cpl;
    cpl.tag          = tag;
    cpl.requester_id = 0;
    cpl.port         = port;
    cpl.status       = int'(CPL_SC);
    cpl.poisoned     = 1'b0;
    cpl.byte_count   = byte_count % 4096;
    cpl.lower_addr   = lower_addr;
    cpl.length       = length;
    return cpl;
  endfunction

  // completions of a read cut at read completion boundaries of 64 bytes, some merged
  task automatic queue_read_completions(longint at, int tag, int port, int byte_count,
                                        int lower_addr, int min_gap, int max_gap,
                                        int merge_percent);
    int remaining = (byte_count == 0) ? 4096 : byte_count;
    int address = lower_addr;
    while (remaining > 0) begin
      int bytes = 64 - address % 64;
      int dwords;
      while (bytes < remaining && bytes < 256 && $urandom_range(99) < merge_percent) bytes += 64;
      if (bytes > remaining) bytes = remaining;
      dwords = (address % 4 + bytes + 3) / 4;
      queue_lookup(at, completion(tag, port, remaining, address % 128, dwords));
      at += longint'($urandom_range(min_gap, max_gap));
      address += bytes;
      remaining -= bytes;
    end
  endtask

  localparam int TARGET_CTX = 170;
  localparam int TARGET_PORT = 2;
  localparam int LONG_TIMEOUT = 1_000_000;
  localparam int NONE = -1;

  typedef struct {
    longint grant;
    int     tag;
    bit     ended;
    bit     timeout;
    longint end_offset;
    bit     completed;
    longint final_offset;
    bit     departed;
  } outcome_t;

  typedef struct packed {
    int prescale;
    int timeout;
    int fillers;
  } setup_t;

  localparam setup_t MEETING_SETUPS[5] = '{
      '{prescale: 0, timeout: 40, fillers: 0},
      '{prescale: 3, timeout: 10, fillers: 5},
      '{prescale: 7, timeout: 9, fillers: 17},
      '{prescale: 63, timeout: 2, fillers: 40},
      '{prescale: 100, timeout: 1, fillers: 63}
  };

  task automatic wait_until(longint at);
    if (cycle > at) fail($sformatf("scenario step at cycle %0d already passed", at));
    while (cycle < at) @(negedge clk);
  endtask

  // completions of every filler on consecutive cycles, from this cycle after the target grant
  int stream_offset = NONE;

  // departure of the target from input 8, at this offset after its grant
  int depart_offset = NONE;

  // one request of the target shape after some fillers, replayed from reset with an optional
  // completion and an optional upset at fixed cycles after its grant
  task automatic target_run(setup_t setup, int lookup_offset, upset_site_e site, int upset_offset,
                            int upset_index, int upset_copy, int upset_bit,
                            output outcome_t outcome);
    longint timeout;
    longint finish;
    int tag;

    reset_dut(3);
    end_at_ctx.delete(TARGET_CTX);
    final_at_ctx.delete(TARGET_CTX);
    configure(setup.prescale, LONG_TIMEOUT);
    for (int filler = 0; filler < setup.fillers; filler++) begin
      queue_alloc(cycle, 1'b0, 1'b0, filler % NUM_ROOT_PORTS, 64, 0, filler);
    end
    wait_queues();
    @(negedge clk);
    blk.cpl_timeout = 24'(setup.timeout);
    grant_now(1'b0, 1'b0, TARGET_PORT, 64, 0, TARGET_CTX, tag);
    blk.cpl_timeout = 24'(LONG_TIMEOUT);

    outcome = '{default: 0};
    outcome.grant = granted_at_ctx[TARGET_CTX];
    outcome.tag = tag;
    timeout = timeout_cycles(setup.prescale, setup.timeout);
    finish = outcome.grant + timeout + longint'(setup.prescale) + 120;

    if (lookup_offset != NONE) begin
      queue_lookup(outcome.grant + longint'(lookup_offset), completion(tag, TARGET_PORT, 64, 0, 16
                   ));
    end
    if (depart_offset != NONE) begin
      depart_at_tag.delete(tag);
      queue_depart(outcome.grant + longint'(depart_offset), tag);
    end
    if (stream_offset != NONE) begin
      for (int filler = 0; filler < setup.fillers; filler++) begin
        queue_lookup(outcome.grant + longint'(stream_offset), completion(
                     tag_of_ctx[filler], filler % NUM_ROOT_PORTS, 64, 0, 16));
      end
    end
    if (upset_offset != NONE) begin
      wait_until(outcome.grant + longint'(upset_offset));
      inject(site, upset_index < 0 ? tag % NUM_TAGS : upset_index, upset_copy, upset_bit);
    end
    wait_until(finish);

    outcome.ended = end_at_ctx.exists(TARGET_CTX);
    if (outcome.ended) begin
      outcome.end_offset = end_at_ctx[TARGET_CTX] - outcome.grant;
      outcome.timeout = end_timeout_ctx[TARGET_CTX];
    end
    outcome.departed  = depart_at_tag.exists(tag) && depart_live_tag[tag];
    outcome.completed = final_at_ctx.exists(TARGET_CTX);
    if (outcome.completed) outcome.final_offset = final_at_ctx[TARGET_CTX] - outcome.grant;
    if (outcome.ended && outcome.completed) fail("request answered twice");
    if (!outcome.ended && !outcome.completed) fail("request never answered");
  endtask

  task automatic calibrate(setup_t setup, output outcome_t outcome);
    target_run(setup, NONE, UPSET_AT_TICKS, NONE, 0, 0, 0, outcome);
    if (!outcome.ended || !outcome.timeout) fail("target did not time out");
    $display("prescale %0d timeout %0d: expiry %0d cycles after the grant", setup.prescale,
             setup.timeout, outcome.end_offset);
  endtask

  // the completion reaches the commit stage in the cycle the expiry would commit
  task automatic test_cpl_timeout_same_cycle();
    foreach (MEETING_SETUPS[index]) begin
      outcome_t quiet;
      outcome_t met;
      calibrate(MEETING_SETUPS[index], quiet);
      target_run(MEETING_SETUPS[index], int'(quiet.end_offset - RESULT_LATENCY), UPSET_AT_TICKS,
                 NONE, 0, 0, 0, met);
      if (!met.completed || met.ended || met.final_offset != quiet.end_offset) begin
        fail($sformatf(
             "same cycle: completed %0b at %0d, ended %0b, expiry was at %0d",
             met.completed,
             met.final_offset,
             met.ended,
             quiet.end_offset
             ));
      end
    end
  endtask

  // an expiry kept waiting by a stream of completions commits within four cycles
  task automatic expiry_behind_stream(setup_t setup);
    outcome_t quiet;
    outcome_t streamed;
    calibrate(setup, quiet);
    for (int start = 30; start >= 4; start -= 13) begin
      stream_offset = int'(quiet.end_offset) - start;
      target_run(setup, NONE, UPSET_AT_TICKS, NONE, 0, 0, 0, streamed);
      stream_offset = NONE;
      if (!streamed.ended || streamed.end_offset < quiet.end_offset ||
          streamed.end_offset > quiet.end_offset + 4) begin
        fail($sformatf(
             "expiry behind a stream from -%0d: at %0d, alone at %0d",
             start,
             streamed.end_offset,
             quiet.end_offset
             ));
      end
      if (model.finals != setup.fillers) fail("stream completions lost behind an expiry");
    end
  endtask

  task automatic test_cpl_timeout_adjacent();
    foreach (MEETING_SETUPS[index]) begin
      outcome_t quiet;
      outcome_t early;
      outcome_t late;
      calibrate(MEETING_SETUPS[index], quiet);

      // completion one cycle ahead of the expiry
      target_run(MEETING_SETUPS[index], int'(quiet.end_offset - RESULT_LATENCY) - 1, UPSET_AT_TICKS,
                 NONE, 0, 0, 0, early);
      if (!early.completed || early.ended || early.final_offset != quiet.end_offset - 1) begin
        fail($sformatf(
             "completion first: completed %0b at %0d, ended %0b",
             early.completed,
             early.final_offset,
             early.ended
             ));
      end

      // completion one cycle after the expiry
      target_run(MEETING_SETUPS[index], int'(quiet.end_offset - RESULT_LATENCY) + 1, UPSET_AT_TICKS,
                 NONE, 0, 0, 0, late);
      if (late.completed || !late.ended || !late.timeout || late.end_offset != quiet.end_offset) begin
        fail($sformatf(
             "timeout first: completed %0b, ended %0b at %0d",
             late.completed,
             late.ended,
             late.end_offset
             ));
      end
    end
    expiry_behind_stream(MEETING_SETUPS[2]);
    expiry_behind_stream(MEETING_SETUPS[3]);
  endtask

  // a departure in the cycle the expiry commits finds the tag ended, one a cycle earlier leaves
  // an ordinary timeout
  task automatic test_depart_expiry_same_cycle();
    foreach (MEETING_SETUPS[index]) begin
      outcome_t quiet;
      outcome_t met;
      calibrate(MEETING_SETUPS[index], quiet);
      for (int delta = -1; delta <= 1; delta++) begin
        depart_offset = int'(quiet.end_offset) + delta;
        target_run(MEETING_SETUPS[index], NONE, UPSET_AT_TICKS, NONE, 0, 0, 0, met);
        depart_offset = NONE;
        if (met.departed != (delta < 0) || !met.ended || !met.timeout ||
            met.end_offset != quiet.end_offset) begin
          fail($sformatf(
               "departure at %0d: departed %0b, ended %0b at %0d, expiry was at %0d",
               delta,
               met.departed,
               met.ended,
               met.end_offset,
               quiet.end_offset
               ));
        end
      end
    end
  endtask

  // a departed request times out as usual, departs once, and a stale or reused tag never departs
  task automatic test_depart_then_timeout();
    int tag;
    int next_tag;
    outcome_t quiet;
    outcome_t met;
    calibrate(MEETING_SETUPS[1], quiet);
    depart_offset = 5;
    target_run(MEETING_SETUPS[1], NONE, UPSET_AT_TICKS, NONE, 0, 0, 0, met);
    depart_offset = NONE;
    if (!met.departed || !met.timeout || met.end_offset != quiet.end_offset) begin
      fail($sformatf(
           "departed request: departed %0b, timeout %0b at %0d, expected at %0d",
           met.departed,
           met.timeout,
           met.end_offset,
           quiet.end_offset
           ));
    end

    // second departure, then the ended tag and its next user
    configure(0, 400);
    grant_now(1'b1, 1'b1, 3, 4, 0, 20, tag);
    queue_depart(cycle + 2, tag);
    wait_queues();
    wait_cycles(1);
    if (!depart_live_tag[tag]) fail("first departure refused");
    queue_depart(cycle + 2, tag);
    wait_queues();
    wait_cycles(1);
    if (depart_live_tag[tag]) fail("second departure accepted");
    while (!end_at_ctx.exists(20)) @(negedge clk);
    if (!end_timeout_ctx[20]) fail("departed request not ended by a timeout");
    queue_depart(cycle, tag);
    wait_queues();
    wait_cycles(1);
    if (depart_live_tag[tag]) fail("departure after the timeout accepted");
    grant_now(1'b1, 1'b0, 3, 4, 0, 21, next_tag);
    if (next_tag % NUM_TAGS != tag % NUM_TAGS) fail("tag not reused");
    queue_depart(cycle, tag);
    wait_queues();
    wait_cycles(1);
    if (depart_live_tag[tag]) fail("stale generation departed");
    queue_depart(cycle, next_tag);
    wait_queues();
    wait_cycles(1);
    if (!depart_live_tag[next_tag]) fail("next user of the tag refused");

    // a final completion committing in the departure cycle ends the tag first
    configure(0, 5000);
    grant_now(1'b1, 1'b0, 4, 4, 0, 22, tag);
    queue_lookup(cycle + 2, completion(tag, 4, 4, 0, 1));
    queue_depart(cycle + 2 + RESULT_LATENCY, tag);
    wait_queues();
    wait_cycles(2);
    if (!final_at_ctx.exists(22)) fail("completion not committed");
    if (depart_live_tag[tag]) fail("departure accepted in the cycle of the final completion");
    drain();
  endtask

  task automatic enter_now(int tag);
    enter_queue.push_back('{at: cycle, tag: tag % NUM_TAGS});
    wait_queues();
  endtask

  task automatic wait_end(int ctx);
    while (!end_at_ctx.exists(ctx)) @(negedge clk);
  endtask

  // A request that timed out in input 8 keeps its index until its departure check or the flush of
  // its port, so timeouts of later requests cannot bring its tag round again.
  task automatic test_queued_wrap();
    int stale;
    int tag;
    int first_round;
    int departed_tag;
    int live_index;
    configure(0, 30);

    // the stale request, then five more that time out in input 8 after it
    grant_now(1'b0, 1'b0, 1, 64, 0, 40, stale);
    enter_now(stale);
    wait_end(40);
    for (int round = 0; round < 5; round++) begin
      grant_now(1'b0, 1'b0, 1, 64, 0, 41 + round, tag);
      if (tag % NUM_TAGS == stale % NUM_TAGS) begin
        fail($sformatf("tag %0h granted while its timed-out request is in input 8", tag));
      end
      if (round == 0) first_round = tag;
      enter_now(tag);
      wait_end(41 + round);
    end

    // one upset copy of the held bit neither frees the index nor holds another
    inject(UPSET_AT_QUEUED, stale % NUM_TAGS, 1, 0);
    inject(UPSET_AT_QUEUED, 20, 2, 0);
    grant_now(1'b0, 1'b0, 1, 64, 0, 47, tag);
    if (tag % NUM_TAGS == stale % NUM_TAGS) fail("held index granted after an upset");
    wait_end(47);
    wait_cycles(2);

    // a request that enters and leaves frees its index with its final completion
    grant_now(1'b0, 1'b0, 3, 4, 0, 50, departed_tag);
    enter_now(departed_tag);
    queue_depart(cycle, departed_tag);
    wait_queues();
    wait_cycles(1);
    if (!depart_live_tag[departed_tag]) fail("departure of a live request refused");
    queue_lookup(cycle, completion(departed_tag, 3, 4, 0, 1));
    wait_queues();
    wait_cycles(4);
    if (!final_at_ctx.exists(50)) fail("completion of the departed request not committed");
    live_index = departed_tag % NUM_TAGS;
    grant_now(1'b0, 1'b0, 3, 4, 0, 51, tag);
    if (tag % NUM_TAGS != live_index) begin
      fail($sformatf("tag %0h granted, expected index %0d freed by its completion", tag, live_index
           ));
    end
    wait_end(51);

    // the stale request leaves and is killed, and only then is its index offered again
    queue_depart(cycle, stale);
    wait_queues();
    wait_cycles(1);
    if (depart_live_tag[stale]) fail("stale request departed");
    wait_cycles(2);
    grant_now(1'b0, 1'b0, 1, 64, 0, 60, tag);
    if (tag != (stale + NUM_TAGS) % (4 * NUM_TAGS)) begin
      fail($sformatf(
           "tag %0h granted after the stale request left, expected %0h",
           tag,
           (stale + NUM_TAGS) % (4 * NUM_TAGS)
           ));
    end
    wait_end(60);

    // the flush of port 1 releases the five requests still in input 8
    wait_cycles(2);
    tags_port  = PORT_W'(1);
    tags_valid = 1'b1;
    while (!contain.tags_done) @(negedge clk);
    tags_valid = 1'b0;
    wait_cycles(3);
    configure(0, 2000);
    for (int request = 0; request < 6; request++) begin
      grant_now(1'b0, 1'b0, 2, 64, 0, 61 + request, tag);
      if (tag % NUM_TAGS != request) begin
        fail($sformatf("tag %0h granted after the flush, expected index %0d", tag, request));
      end
    end
    if (first_round % NUM_TAGS != 1) fail("first round did not take the next index");
    wait_end(66);
  endtask

  // Input 8 reinitialized. Every request queued in it ends at once with an
  // error, a request that has left it or never entered it does not, and an
  // index held by a request that timed out while queued is offered again.
  task automatic test_purge_queued();
    int tag;
    int held_index;
    int offered[int];
    configure(0, 40);
    grant_now(1'b0, 1'b0, 1, 64, 0, 10, tag);
    held_index = tag % NUM_TAGS;
    enter_now(tag);
    wait_end(10);

    configure(383, 50_000);
    for (int k = 0; k < 20; k++) begin
      grant_now(k % 3 == 0, k % 3 == 1, k % NUM_ROOT_PORTS, 64, 0, 20 + k, tag);
      if (tag % NUM_TAGS == held_index) fail("index of a queued request offered");
      if (k < 12) enter_now(tag);
      if (k < 4) queue_depart(cycle, tag);
    end
    wait_queues();
    wait_cycles(2);
    end_ready_percent = 60;
    purge_request = 1'b1;
    wait_cycles(2 * TAGS_DONE_CYCLES);
    end_ready_percent = 100;
    for (int k = 0; k < 20; k++) begin
      bit want_end;
      want_end = k >= 4 && k < 12;
      if (end_at_ctx.exists(20 + k) != want_end) begin
        fail($sformatf("request %0d: ended %0b, expected %0b", k, end_at_ctx.exists(20 + k),
                       want_end));
      end else if (want_end && end_timeout_ctx[20 + k]) begin
        fail($sformatf("request %0d ended as a timeout", k));
      end
    end
    if (model.purged_ends != 8) fail($sformatf("%0d requests ended by the purge", model.purged_ends));

    // twelve requests are still out, so the other 52 indices are offered, the held one among them
    for (int k = 0; k < NUM_TAGS - 12; k++) begin
      grant_now(1'b0, 1'b0, 2, 64, 0, 100 + k, tag);
      offered[tag%NUM_TAGS] = 1;
    end
    if (!offered.exists(held_index)) fail("index held in input 8 not offered after the purge");
    wait_cycles(4);
    if (tag_bus.alloc_ready) fail("a tag offered while all 64 are in use");
  endtask

  // A request whose header was lost in input 8 leaves it without a departure
  // check. Its index is held after its timeout until input 8 holds no request.
  task automatic test_empty_frees_queued();
    int lost;
    int tag;
    configure(0, 40);
    grant_now(1'b0, 1'b0, 5, 64, 0, 30, lost);
    enter_now(lost);
    wait_end(30);
    if (end_timeout_ctx[30] != 1'b1) fail("lost request not ended by its timeout");
    for (int k = 0; k < 3; k++) begin
      grant_now(1'b0, 1'b0, 5, 64, 0, 31 + k, tag);
      if (tag % NUM_TAGS == lost % NUM_TAGS) fail("index of the lost request offered");
      wait_end(31 + k);
    end
    input8_empty = 1'b1;
    wait_cycles(3);
    input8_empty = 1'b0;
    grant_now(1'b0, 1'b0, 5, 64, 0, 40, tag);
    if (tag % NUM_TAGS != lost % NUM_TAGS) begin
      fail($sformatf("tag %0h offered, expected the freed index %0d", tag, lost % NUM_TAGS));
    end
    wait_end(40);
  endtask

  // every single upset must leave the outcome exactly as without it
  task automatic upset_sweep(setup_t setup, upset_site_e site, int first_offset, int last_offset,
                             int step, int upset_index);
    outcome_t quiet;
    calibrate(setup, quiet);
    for (int offset = first_offset; offset <= last_offset; offset += step) begin
      outcome_t upset_outcome;
      int copy = $urandom_range(2);
      int bit_index = $urandom_range(site_width(site) - 1);
      if (offset < 1) continue;
      target_run(setup, NONE, site, offset, upset_index, copy, bit_index, upset_outcome);
      if (!upset_outcome.ended || upset_outcome.end_offset != quiet.end_offset) begin
        fail($sformatf(
             "site %0d copy %0d bit %0d at +%0d: expiry at %0d, expected %0d",
             site,
             copy,
             bit_index,
             offset,
             upset_outcome.end_offset,
             quiet.end_offset
             ));
      end
    end
  endtask

  task automatic test_timer_upset_expiry();
    for (int index = 1; index <= 3; index++) begin
      setup_t   setup = MEETING_SETUPS[index];
      outcome_t quiet;
      calibrate(setup, quiet);
      upset_sweep(setup, UPSET_AT_TICKS, int'(quiet.end_offset) - 70, int'(quiet.end_offset), 1,
                  NONE);
      upset_sweep(setup, UPSET_AT_PRESCALER, int'(quiet.end_offset) - 70, int'(quiet.end_offset), 1,
                  NONE);
      upset_sweep(setup, UPSET_AT_SWEEP_CTRL, int'(quiet.end_offset) - 70, int'(quiet.end_offset),
                  2, NONE);
      upset_sweep(setup, UPSET_AT_SWEEP_VISIT, int'(quiet.end_offset) - 70, int'(quiet.end_offset),
                  2, NONE);
      upset_sweep(setup, UPSET_AT_SWEEP_CANDIDATE, int'(quiet.end_offset) - 70,
                  int'(quiet.end_offset), 2, NONE);
    end
  endtask

  task automatic test_stamp_upset();
    for (int index = 1; index <= 3; index++) begin
      setup_t   setup = MEETING_SETUPS[index];
      outcome_t quiet;
      calibrate(setup, quiet);
      upset_sweep(setup, UPSET_AT_STAMP, 1, int'(quiet.end_offset), 1, NONE);

      // stamps of a waiting filler and of a free tag
      upset_sweep(setup, UPSET_AT_STAMP, 1, int'(quiet.end_offset), 3, 0);
      upset_sweep(setup, UPSET_AT_STAMP, 1, int'(quiet.end_offset), 3, NUM_TAGS - 1);
    end

    // an upset copy that looks expired long before the stamp
    for (int offset = 1; offset < 30; offset++) begin
      outcome_t quiet;
      outcome_t upset_outcome;
      calibrate(MEETING_SETUPS[2], quiet);
      target_run(MEETING_SETUPS[2], NONE, UPSET_AT_STAMP, offset, NONE, offset % 3,
                 wk_cpl_tracker_pkg::TICK_W - 1 - offset % 8, upset_outcome);
      if (upset_outcome.end_offset != quiet.end_offset) fail("stamp upset moved the expiry");
    end
  endtask

  task automatic test_tag_state_upset();
    for (int index = 1; index <= 3; index++) begin
      setup_t   setup = MEETING_SETUPS[index];
      outcome_t quiet;
      outcome_t met;
      calibrate(setup, quiet);

      // the request's own state, valid and generation bits
      upset_sweep(setup, UPSET_AT_STATE, 1, int'(quiet.end_offset) + 1, 1, NONE);

      // a filler in use and the free tag that the next grant takes
      upset_sweep(setup, UPSET_AT_STATE, 1, int'(quiet.end_offset), 4, 0);
      upset_sweep(setup, UPSET_AT_STATE, 1, int'(quiet.end_offset), 4, setup.fillers + 1);

      // an upset in the commit cycle of a completion meeting the expiry
      for (int copy = 0; copy < 3; copy++) begin
        for (int bit_index = 0; bit_index < 3; bit_index++) begin
          target_run(setup, int'(quiet.end_offset - RESULT_LATENCY), UPSET_AT_STATE,
                     int'(quiet.end_offset), NONE, copy, bit_index, met);
          if (!met.completed || met.ended || met.final_offset != quiet.end_offset) begin
            fail($sformatf("state upset copy %0d bit %0d in the meeting cycle", copy, bit_index));
          end
        end
      end
    end

    // an upset pick register never grants a tag in use
    reset_dut(3);
    configure(3, LONG_TIMEOUT);
    for (int request = 0; request < 40; request++) begin
      queue_alloc(cycle, 1'b0, 1'b0, 1, 64, 0, request);
    end
    wait_queues();
    for (int round = 0; round < 24; round++) begin
      int tag;
      inject(UPSET_AT_PICK, 0, round % 3, round % 9);
      grant_now(1'b0, 1'b0, 2, 64, 0, 40 + round, tag);
    end
    if (model.outstanding() != 64) fail("grants lost after pick register upsets");

    // a free tag upset to look valid in one copy is still granted
    reset_dut(3);
    configure(3, LONG_TIMEOUT);
    for (int round = 0; round < 12; round++) begin
      int tag;
      inject(UPSET_AT_STATE, round, round % 3, 2);
      grant_now(1'b0, 1'b0, round % NUM_ROOT_PORTS, 32, 0, round, tag);
      if (tag != round) fail($sformatf("grant %0d took tag %0h", round, tag));
    end
  endtask

  // a timed-out tag comes back with the next generation, and its late completion is unexpected
  task automatic test_late_cpl_reuse();
    int old_tag;
    int new_tag;
    int filler_tag;

    configure(1, LONG_TIMEOUT);
    for (int filler = 0; filler < NUM_TAGS - 1; filler++) begin
      queue_alloc(cycle, 1'b0, 1'b0, filler % NUM_ROOT_PORTS, 64, 0, filler);
    end
    wait_queues();
    wait_cycles(2);

    for (int round = 0; round < 6; round++) begin
      bit is_config = round % 3 == 2;
      int byte_count = is_config ? 4 : 128;
      int lower_addr = is_config ? 0 : 16;
      int length = is_config ? 1 : 32;
      int ctx = 100 + 2 * round;

      // request A times out
      blk.cpl_timeout = 24'(10);
      grant_now(is_config, 1'b0, 4, byte_count, lower_addr, ctx, old_tag);
      blk.cpl_timeout = 24'(LONG_TIMEOUT);
      while (!end_at_ctx.exists(ctx)) @(negedge clk);
      if (!end_timeout_ctx[ctx]) fail("request A did not time out");

      // request B of the same shape takes the only free tag
      grant_now(is_config, 1'b0, 4, byte_count, lower_addr, ctx + 1, new_tag);
      if (new_tag % NUM_TAGS != old_tag % NUM_TAGS) fail("request B did not reuse the tag");
      if (new_tag / NUM_TAGS != (old_tag / NUM_TAGS + 1) % 4) begin
        fail($sformatf("tag %0h reused as %0h, generation not advanced", old_tag, new_tag));
      end

      // the late completion of A, then B's own
      queue_lookup(cycle, completion(old_tag, 4, byte_count, lower_addr, length));
      queue_lookup(cycle + 4, completion(new_tag, 4, byte_count, lower_addr, length));
      wait_queues();
      wait_cycles(6);
      if (!final_at_ctx.exists(ctx + 1)) fail("request B not completed by its own completion");
      if (final_at_ctx.exists(ctx)) fail("request A completed by a late completion");
    end

    // a late completion between the completions of the next user
    filler_tag = tag_of_ctx[0];
    blk.cpl_timeout = 24'(10);
    grant_now(1'b0, 1'b0, 6, 256, 0, 200, old_tag);
    blk.cpl_timeout = 24'(LONG_TIMEOUT);
    while (!end_at_ctx.exists(200)) @(negedge clk);
    grant_now(1'b0, 1'b0, 6, 256, 0, 201, new_tag);
    queue_lookup(cycle, completion(new_tag, 6, 256, 0, 16));
    queue_lookup(cycle, completion(old_tag, 6, 192, 64, 16));
    queue_lookup(cycle, completion(new_tag, 6, 192, 64, 48));
    wait_queues();
    wait_cycles(6);
    if (!final_at_ctx.exists(201)) fail("interleaved late completion disturbed the next user");
    if (filler_tag != 0) fail("first filler did not take tag 0");
  endtask

  // the 65th request waits until a tag is freed, and then takes that tag
  task automatic test_all_tags_busy();
    int freed_tag;
    int waiting_tag;

    configure(2, LONG_TIMEOUT);
    for (int request = 0; request <= NUM_TAGS; request++) begin
      queue_alloc(cycle, 1'b0, 1'b0, request % NUM_ROOT_PORTS, 64, 0, request);
    end
    while (grants_seen < NUM_TAGS) @(negedge clk);
    wait_cycles(50);
    if (tag_bus.alloc_ready) fail("alloc_ready high with every tag in use");
    if (tag_of_ctx.exists(NUM_TAGS)) fail("65th request granted with every tag in use");

    // a final completion frees a tag
    freed_tag = tag_of_ctx[37];
    queue_lookup(cycle, completion(freed_tag, 37 % NUM_ROOT_PORTS, 64, 0, 16));
    while (!tag_of_ctx.exists(NUM_TAGS)) @(negedge clk);
    waiting_tag = tag_of_ctx[NUM_TAGS];
    if (waiting_tag != freed_tag) fail($sformatf("65th request took tag %0h", waiting_tag));
    if (granted_at_ctx[NUM_TAGS] != final_at_ctx[37] + 2) begin
      fail($sformatf(
           "freed tag granted %0d cycles after the completion",
           granted_at_ctx[NUM_TAGS] - final_at_ctx[37]
           ));
    end

    queue_lookup(cycle, completion(tag_of_ctx[NUM_TAGS], NUM_TAGS % NUM_ROOT_PORTS, 64, 0, 16));
    for (int request = 0; request < NUM_TAGS; request++) begin
      if (request != 37) begin
        queue_lookup(cycle, completion(tag_of_ctx[request], request % NUM_ROOT_PORTS, 64, 0, 16));
      end
    end
    wait_queues();
    wait_cycles(6);
    if (model.outstanding() != 0) fail("tags still in use after their completions");

    // all 64 again, short timeouts this time
    blk.cpl_timeout = 24'(5);
    for (int request = 0; request < NUM_TAGS; request++) begin
      queue_alloc(cycle, 1'b1, request % 2 == 1, request % NUM_ROOT_PORTS, 4, 0, 64 + request);
    end
    wait_queues();
    while (model.outstanding() != 0) @(negedge clk);
    if (model.timeouts != NUM_TAGS) fail("not every short request timed out");
  endtask

  // completions cut at read completion boundaries, back to back, spaced and interleaved
  task automatic test_multi_cpl();
    int tag_a;
    int tag_b;
    int tag_c;
    int tag_d;

    configure(7, LONG_TIMEOUT);

    // 4096 bytes in 64 completions on consecutive cycles
    grant_now(1'b0, 1'b0, 3, 0, 0, 1, tag_a);
    queue_read_completions(cycle, tag_a, 3, 0, 0, 0, 0, 0);
    wait_queues();
    wait_cycles(6);

    // one-cycle gaps, then random gaps with merged pieces
    grant_now(1'b0, 1'b0, 3, 1000, 61, 2, tag_a);
    queue_read_completions(cycle, tag_a, 3, 1000, 61, 2, 2, 0);
    grant_now(1'b0, 1'b0, 5, 2000, 7, 3, tag_b);
    queue_read_completions(cycle, tag_b, 5, 2000, 7, 0, 3, 50);
    wait_queues();
    wait_cycles(6);

    // a short read ending inside a dword
    grant_now(1'b0, 1'b0, 0, 7, 1, 4, tag_c);
    queue_lookup(cycle, completion(tag_c, 0, 7, 1, 2));
    wait_queues();
    wait_cycles(6);

    // two reads interleaved piece by piece on consecutive cycles
    grant_now(1'b0, 1'b0, 1, 640, 0, 5, tag_c);
    grant_now(1'b0, 1'b0, 2, 640, 32, 6, tag_d);
    queue_read_completions(cycle, tag_c, 1, 640, 0, 2, 2, 0);
    queue_read_completions(cycle + 1, tag_d, 2, 640, 32, 2, 2, 0);
    wait_queues();
    wait_cycles(6);

    // a piece repeated after it was taken, then the rest
    grant_now(1'b0, 1'b0, 4, 192, 0, 7, tag_a);
    queue_lookup(cycle, completion(tag_a, 4, 192, 0, 16));
    queue_lookup(cycle, completion(tag_a, 4, 192, 0, 16));
    queue_lookup(cycle, completion(tag_a, 4, 128, 64, 16));
    queue_lookup(cycle + 2, completion(tag_a, 4, 128, 64, 16));
    queue_lookup(cycle + 2, completion(tag_a, 4, 64, 0, 16));
    wait_queues();
    wait_cycles(6);

    // many reads at once with random cuts and gaps
    for (int read = 0; read < 24; read++) begin
      int tag;
      int byte_count = $urandom_range(1, 4096);
      int lower_addr = $urandom_range(127);
      grant_now(1'b0, 1'b0, read % NUM_ROOT_PORTS, byte_count % 4096, lower_addr, 10 + read, tag);
      queue_read_completions(cycle + longint'($urandom_range(20)), tag, read % NUM_ROOT_PORTS,
                             byte_count, lower_addr, 0, 2, 40);
    end
    wait_queues();
    wait_cycles(6);

    for (int ctx = 1; ctx < 34; ctx++) begin
      if (tag_of_ctx.exists(ctx) && !final_at_ctx.exists(ctx)) begin
        fail($sformatf("read %0d not completed", ctx));
      end
    end
    if (model.outstanding() != 0) fail("reads still outstanding");
    if (model.unexpected != 2)
      fail($sformatf("%0d unexpected completions, expected 2", model.unexpected));
  endtask

  // each field that must match, and the completion kinds that end a request in error
  task automatic test_mismatch_checks();
    int   tag;
    cpl_t bad;

    configure(7, LONG_TIMEOUT);
    grant_now(1'b0, 1'b0, 5, 256, 32, 1, tag);
    bad = completion(tag, 5, 256, 32, 64);
    bad.requester_id = 64;
    queue_lookup(cycle, bad);
    bad = completion(tag, 4, 256, 32, 64);
    queue_lookup(cycle, bad);
    bad = completion(tag, NUM_PORTS - 1, 256, 32, 64);
    queue_lookup(cycle, bad);
    bad = completion(tag, 5, 255, 32, 64);
    queue_lookup(cycle, bad);
    bad = completion(tag, 5, 256, 36, 64);
    queue_lookup(cycle, bad);
    bad = completion(tag ^ 64, 5, 256, 32, 64);
    queue_lookup(cycle, bad);
    bad = completion(tag ^ 1, 5, 256, 32, 64);
    queue_lookup(cycle, bad);
    wait_queues();
    wait_cycles(6);
    if (model.unexpected != 7)
      fail($sformatf("%0d unexpected completions, expected 7", model.unexpected));
    if (model.outstanding() != 1) fail("mismatched completions changed the request");
    queue_lookup(cycle, completion(tag, 5, 256, 32, 64));
    wait_queues();
    wait_cycles(6);
    if (!final_at_ctx.exists(1)) fail("matching completion not taken after the mismatches");

    // error completions end the request with an error
    grant_now(1'b0, 1'b0, 5, 256, 32, 2, tag);
    bad = completion(tag, 5, 256, 32, 0);
    bad.status = int'(CPL_UR);
    queue_lookup(cycle, bad);
    grant_now(1'b0, 1'b0, 6, 300, 1, 3, tag);
    queue_lookup(cycle, completion(tag, 6, 300, 1, 16));
    bad = completion(tag, 6, 237, 64, 16);
    bad.poisoned = 1'b1;
    queue_lookup(cycle + 1, bad);
    grant_now(1'b0, 1'b0, 7, 64, 0, 4, tag);
    queue_lookup(cycle, completion(tag, 7, 64, 0, 0));
    grant_now(1'b1, 1'b0, 0, 4, 0, 5, tag);
    bad = completion(tag, 0, 4, 0, 0);
    bad.status = int'(CPL_CRS);
    queue_lookup(cycle, bad);
    grant_now(1'b1, 1'b0, 1, 4, 0, 6, tag);
    queue_lookup(cycle, completion(tag, 1, 4, 4, 1));
    queue_lookup(cycle + 1, completion(tag, 1, 4, 0, 1));
    grant_now(1'b1, 1'b1, 2, 4, 0, 7, tag);
    queue_lookup(cycle, completion(tag, 2, 4, 0, 0));
    grant_now(1'b1, 1'b1, 3, 4, 0, 8, tag);
    bad = completion(tag, 3, 4, 0, 0);
    bad.status = int'(CPL_CA);
    queue_lookup(cycle, bad);
    wait_queues();
    wait_cycles(6);
    if (model.outstanding() != 0) fail("error completions did not end their requests");
  endtask

  task automatic contain_port(int port);
    @(negedge clk);
    tags_port  = PORT_W'(port);
    tags_valid = 1'b1;
    while (!contain.tags_done) @(negedge clk);
    wait_cycles($urandom_range(1, 6));
    tags_valid = 1'b0;
    @(negedge clk);
    if (contain.tags_done) fail("tags_done held after tags_valid fell");
  endtask

  // Requests to a contained port that take their tags before, during or after
  // its tags step are dropped by the bridge, and each ends exactly once with no timeout.
  task automatic test_drop_after_tags();
    int tag;
    configure(383, 50_000);
    for (int round = 0; round < 8; round++) begin
      end_ready_percent = (round % 2 == 0) ? 100 : 50;
      for (int request = 0; request < 24; request++) begin
        queue_alloc(cycle, request % 5 == 4, request % 7 == 6, request % 3 == 0 ? 2 : 3, 64, 0,
                    request);
      end
      wait_queues();

      // the first grants of the port go before the step, the rest during and after it
      fork
        begin
          wait_cycles(4);
          contain_port(3);
        end
        for (int k = 0; k < 14; k++) begin
          automatic int ctx = 100 + 16 * round + k;
          wait_cycles($urandom_range(0, 3 + round));
          grant_now(k % 4 == 3, k % 4 == 2, 3, 64, 0, ctx, tag);
          drop_queue.push_back('{at: cycle + longint'($urandom_range(0, 2)), tag: tag});
        end
      join
      wait_queues();
      wait_cycles(2 * TAGS_DONE_CYCLES);

      for (int k = 0; k < 14; k++) begin
        automatic int ctx = 100 + 16 * round + k;
        if (!end_at_ctx.exists(ctx)) fail($sformatf("dropped request %0h never ended", ctx));
        else if (end_timeout_ctx[ctx])
          fail($sformatf("dropped request %0h ended as a timeout", ctx));
      end
      if (model.outstanding() != 8) begin
        fail($sformatf("%0d requests outstanding, expected the 8 of port 2", model.outstanding()));
      end
      contain_port(2);
      if (model.outstanding() != 0) fail("requests of port 2 left after its containment");
    end
    if (model.dropped_ends == 0) fail("no end was due to a drop");
  endtask

  // containment ends the tags of its port only, also against timeouts and lookups
  task automatic test_contain_ends_port();
    int ended;

    configure(7, LONG_TIMEOUT);
    end_ready_percent = 60;
    for (int request = 0; request < 48; request++) begin
      queue_alloc(cycle, request % 5 == 4, request % 10 == 9, $urandom_range(NUM_ROOT_PORTS - 1),
                  request % 5 == 4 ? 4 : 64, 0, request);
    end
    wait_queues();
    wait_cycles(4);
    contain_port(3);
    ended = model.contained;

    // the others still complete, and the ended ones get no match
    for (int request = 0; request < 48; request++) begin
      int port = model.tags[tag_of_ctx[request]%NUM_TAGS].port;
      if (request % 5 == 4) begin
        queue_lookup(cycle, completion(tag_of_ctx[request], port, 4, 0, request % 10 == 9 ? 0 : 1));
      end else begin
        queue_lookup(cycle, completion(tag_of_ctx[request], port, 64, 0, 16));
      end
    end
    wait_queues();
    wait_cycles(6);
    if (model.outstanding() != 0) fail("requests of other ports not completed");
    if (model.unexpected != ended) fail("completions of contained requests matched");

    // containment meeting the expiry of the same tags
    for (int round = 0; round < 6; round++) begin
      blk.cpl_timeout = 24'(8 + round);
      for (int request = 0; request < 20; request++) begin
        queue_alloc(cycle, 1'b0, 1'b0, request % 2 == 0 ? 5 : request % NUM_ROOT_PORTS, 64, 0,
                    64 + request);
      end
      wait_queues();
      wait_cycles(40 + 3 * round);
      contain_port(5);
      while (model.outstanding() != 0) @(negedge clk);
    end

    // every tag to the contained port, with the end events held back often
    for (int round = 0; round < 6; round++) begin
      end_ready_percent = 10 + 10 * round;
      for (int request = 0; request < NUM_TAGS; request++) begin
        queue_alloc(cycle, 1'b0, 1'b0, 7, 64, 0, request);
      end
      wait_queues();
      contain_port(7);
      if (model.outstanding() != 0) fail("tags of the contained port left in use");
    end
    end_ready_percent = 60;

    // no tags of the port at all, and lookups streaming meanwhile
    blk.cpl_timeout   = 24'(LONG_TIMEOUT);
    contain_port(6);
    for (int request = 0; request < 16; request++) begin
      queue_alloc(cycle, 1'b0, 1'b0, request % 2 == 0 ? 1 : 0, 4096 - 64, 0, 128 + request);
    end
    wait_queues();
    wait_cycles(2);
    for (int request = 0; request < 16; request += 2) begin
      queue_read_completions(cycle, tag_of_ctx[128+request], 1, 4096 - 64, 0, 0, 0, 0);
    end
    wait_cycles(20);
    contain_port(0);
    wait_queues();
    wait_cycles(6);
    if (model.outstanding() != 0) fail("requests left after containment and completion");
  endtask

  // one request at a time, granted at phases that step through every sweep position and
  // prescaler phase, so that both ends of the expiry window are reached
  task automatic window_scan(int prescale, int timeout, int fillers, output longint least,
                             output longint most);
    longint timeout_total = timeout_cycles(prescale, timeout);
    longint step = timeout_total + longint'(prescale) + 101;
    longint base;
    reset_dut(2);
    configure(prescale, LONG_TIMEOUT);
    for (int filler = 0; filler < fillers; filler++) begin
      queue_alloc(cycle, 1'b0, 1'b0, filler % NUM_ROOT_PORTS, 64, 0, filler);
    end
    wait_queues();
    blk.cpl_timeout = 24'(timeout);
    least = timeout_total + 1000;
    most = 0;
    base = cycle + 4;

    // an odd step visits every phase of a power-of-two period
    if (step % 2 == 0) step++;
    for (int round = 0; round < 64; round++) begin
      int     tag;
      longint elapsed;
      wait_until(base + longint'(round) * step);
      end_at_ctx.delete(100 + round);
      grant_now(1'b0, 1'b0, 3, 64, 0, 100 + round, tag);
      while (!end_at_ctx.exists(100 + round)) @(negedge clk);
      elapsed = end_at_ctx[100+round] - granted_at_ctx[100+round] - timeout_total;
      if (elapsed < least) least = elapsed;
      if (elapsed > most) most = elapsed;
    end
    $display("prescale %0d: expiry from T + %0d to T + %0d cycles", prescale, least, most);
  endtask

  localparam int PRESCALES[11] = '{0, 1, 2, 5, 31, 62, 63, 64, 65, 127, 383};

  // every expiry between T + 2 and T + prescale + 65 cycles, over prescale values
  task automatic test_timeout_bound();
    longint least;
    longint most;

    // both ends of the window are reached
    window_scan(0, 40, 0, least, most);
    if (least != EXPIRY_MIN_EXTRA || most != EXPIRY_MAX_EXTRA) fail("window at prescale 0");
    window_scan(63, 3, NUM_TAGS - 1, least, most);
    if (most != 63 + EXPIRY_MAX_EXTRA) fail("window at prescale 63");
    window_scan(5, 30, 20, least, most);
    reset_dut(2);

    foreach (PRESCALES[index]) begin
      int max_timeout = PRESCALES[index] > 100 ? 12 : 60;
      configure(PRESCALES[index], 1);
      for (int request = 0; request < 40; request++) begin
        int tag;
        blk.cpl_timeout = 24'($urandom_range(max_timeout));
        wait_cycles($urandom_range(PRESCALES[index] + 3));
        grant_now(request % 4 == 0, request % 8 == 0, request % NUM_ROOT_PORTS,
                  request % 4 == 0 ? 4 : 128, 0, request, tag);
      end
      while (model.outstanding() != 0) @(negedge clk);
    end

    // a timeout of 0 counts as 1 tick
    configure(9, 0);
    for (int request = 0; request < 8; request++) begin
      queue_alloc(cycle + 3 * request, 1'b0, 1'b0, 1, 64, 0, 50 + request);
    end
    wait_queues();
    while (model.outstanding() != 0) @(negedge clk);

    if (model.timeouts != 11 * 40 + 8) fail($sformatf("%0d timeouts", model.timeouts));

    // stamps across the wrap of the tick counter
    reset_dut(2);
    configure(0, 1);
    @(negedge clk);
    dut.u_time.u_ticks.copy_a = 25'h1FF_FFEB;
    dut.u_time.u_ticks.copy_b = 25'h1FF_FFEB;
    dut.u_time.u_ticks.copy_c = 25'h1FF_FFEB;
    for (int request = 0; request < 40; request++) begin
      int tag;
      blk.cpl_timeout = 24'($urandom_range(1, 60));
      grant_now(1'b0, 1'b0, 2, 64, 0, request, tag);
    end
    while (model.outstanding() != 0) @(negedge clk);

    // the largest timeout never expires early
    configure(65535, 16_777_215);
    for (int request = 0; request < 4; request++) begin
      queue_alloc(cycle, 1'b0, 1'b0, 3, 64, 0, 90 + request);
    end
    wait_queues();
    wait_cycles(200_000);
    if (model.outstanding() != 4) fail("largest timeout expired");
    if (model.timeouts != 40) fail($sformatf("%0d timeouts after the wrap", model.timeouts));
  endtask

  // ticks longer than a pass leave the sweeper idle between passes, so every pass starts at the
  // index where the last one stopped and a lone tag is visited at the same offset from its tick
  task automatic test_sweep_idle();
    localparam int PRESCALE = 99;
    longint timeout_total = timeout_cycles(PRESCALE, 1);
    longint least = timeout_total + 1000;
    longint most = 0;
    longint base;

    reset_dut(2);
    configure(PRESCALE, 1);
    base = cycle + 4;

    // a step of four ticks and one cycle moves the grant through every phase of the tick
    for (int round = 0; round <= PRESCALE; round++) begin
      int     tag;
      longint elapsed;
      wait_until(base + longint'(round) * (4 * (longint'(PRESCALE) + 1) + 1));
      grant_now(1'b0, 1'b0, 3, 64, 0, 100 + round, tag);
      while (!end_at_ctx.exists(100 + round)) @(negedge clk);
      elapsed = end_at_ctx[100+round] - granted_at_ctx[100+round] - timeout_total;
      if (elapsed < least) least = elapsed;
      if (elapsed > most) most = elapsed;
    end
    $display("prescale %0d: lone request ends from T + %0d to T + %0d cycles", PRESCALE, least,
             most);
    if (most - least != longint'(PRESCALE)) begin
      fail($sformatf(
           "expiry spread over %0d cycles, one tick is %0d", most - least + 1, PRESCALE + 1));
    end
  endtask

  // a taken tag is replaced at once by the lowest other free tag, so grants run back to back
  task automatic test_alloc_back_to_back();
    configure(383, LONG_TIMEOUT);
    for (int request = 0; request < NUM_TAGS; request++) begin
      queue_alloc(cycle, 1'b0, 1'b0, request % NUM_ROOT_PORTS, 64, 0, request);
    end
    wait_queues();
    for (int request = 0; request < NUM_TAGS; request++) begin
      if (tag_of_ctx[request] % NUM_TAGS != request) begin
        fail($sformatf("request %0d took tag %0h", request, tag_of_ctx[request]));
      end
      if (granted_at_ctx[request] != granted_at_ctx[0] + longint'(request)) begin
        fail($sformatf(
             "request %0d granted %0d cycles after the first",
             request,
             granted_at_ctx[request] - granted_at_ctx[0]
             ));
      end
    end

    for (int request = 0; request < NUM_TAGS; request++) begin
      queue_lookup(cycle, completion(tag_of_ctx[request], request % NUM_ROOT_PORTS, 64, 0, 16));
    end
    wait_queues();
    while (model.outstanding() != 0) @(negedge clk);
  endtask

  // random traffic from a device model, with late, bad and missing completions
  bit traffic_on;
  int next_ctx;

  function automatic cpl_t corrupt(cpl_t cpl);
    case ($urandom_range(
        4
    ))
      0: cpl.requester_id = 64;
      1: cpl.port = (cpl.port + 1) % NUM_PORTS;
      2: cpl.byte_count = (cpl.byte_count + 1) % 4096;
      3: cpl.lower_addr = (cpl.lower_addr + 4) % 128;
      default: cpl.tag = cpl.tag ^ 64;
    endcase
    return cpl;
  endfunction

  task automatic respond(grant_t grant);
    longint timeout = timeout_cycles(int'(blk.prescale), int'(blk.cpl_timeout));
    longint at;
    int     choice = $urandom_range(99);
    int     length = grant.is_config && !grant.is_write ? 1 : 0;
    cpl_t   cpl;

    if (choice < 60) at = grant.at + longint'($urandom_range(2, int'(timeout)));
    else at = grant.at + timeout + longint'(blk.prescale) + longint'($urandom_range(60, 300));
    if (choice >= 80 && choice < 88) return;

    if (grant.is_config) begin
      cpl = completion(grant.tag, grant.port, 4, 0, length);
    end else begin
      cpl = completion(grant.tag, grant.port, grant.byte_count, grant.lower_addr, 0);
    end
    if (choice >= 70 && choice < 80) begin
      cpl.status = int'(CPL_UR);
      cpl.length = 0;
      queue_lookup(at, cpl);
    end else if (choice >= 88) begin
      queue_lookup(at, corrupt(cpl));
      if (grant.is_config) queue_lookup(at + 1, cpl);
      else
        queue_read_completions(at + 1, grant.tag, grant.port, grant.byte_count, grant.lower_addr, 0,
                               2, 30);
    end else if (grant.is_config) begin
      queue_lookup(at, cpl);
    end else begin
      queue_read_completions(at, grant.tag, grant.port, grant.byte_count, grant.lower_addr, 0, 3,
                             30);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      if (alloc_queue.size() < 2 && $urandom_range(99) < 30) begin
        automatic int kind = $urandom_range(9);
        automatic int byte_count = kind < 7 ? $urandom_range(1, 1024) : 4;
        queue_alloc(cycle, kind >= 7, kind == 9, $urandom_range(NUM_ROOT_PORTS - 1), byte_count,
                    kind < 7 ? $urandom_range(127) : 0, next_ctx);
        next_ctx = (next_ctx + 1) % 200;
      end
      if ($urandom_range(99) < 8) begin
        automatic int index = $urandom_range(NUM_TAGS - 1);
        automatic int gen = ($urandom_range(9) == 0) ? $urandom_range(3) : model.tags[index].gen;
        queue_depart(cycle, gen * NUM_TAGS + index);
      end
      while (grant_log.size() > 0) respond(grant_log.pop_front());
    end else begin
      grant_log.delete();
    end
  end

  task automatic run_traffic(int cycles);
    traffic_on = 1'b1;
    wait_cycles(cycles);
    traffic_on = 1'b0;
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    while (model.outstanding() != 0) @(negedge clk);
    wait_queues();
    wait_cycles(8);
  endtask

  // reset in mid-traffic, then a grant and a stale completion in the first cycle after it
  task automatic test_reset_mid();
    end_ready_percent = 80;
    for (int round = 0; round < 6; round++) begin
      int stale_tag;
      int stale_port;
      longint first;
      configure($urandom_range(7), $urandom_range(20, 200));
      run_traffic($urandom_range(500, 3000));
      if (round % 2 == 1) begin
        tags_port  = PORT_W'($urandom_range(NUM_ROOT_PORTS - 1));
        tags_valid = 1'b1;
        wait_cycles($urandom_range(1, 40));
      end
      stale_tag = -1;
      for (int index = 0; index < NUM_TAGS; index++) begin
        if (model.tags[index].busy) begin
          stale_tag  = model.tags[index].gen * NUM_TAGS + index;
          stale_port = model.tags[index].port;
        end
      end
      if (stale_tag < 0) fail("no request outstanding at the reset");
      tag_of_ctx.delete(250);
      final_at_ctx.delete(250);

      reset_dut($urandom_range(1, 3));
      first = cycle;
      queue_alloc(first, 1'b0, 1'b0, 1, 64, 0, 250);
      queue_lookup(first, completion(stale_tag, stale_port, 64, 0, 16));
      @(negedge clk);
      if (!tag_of_ctx.exists(250) || granted_at_ctx[250] != first || tag_of_ctx[250] != 0) begin
        fail("no grant of tag 0 in the first cycle after reset");
      end
      if (contain.tags_done) fail("tags_done high after reset");
      wait_cycles(6);
      if (model.unexpected != 1) fail("stale completion matched after reset");
      queue_lookup(cycle, completion(0, 1, 64, 0, 16));
      wait_cycles(6);
      if (!final_at_ctx.exists(250) || final_at_ctx[250] < first)
        fail("first request not completed");
      run_traffic($urandom_range(200, 800));
      drain();
    end
  endtask

  task automatic test_random();
    end_ready_percent = 75;
    for (int round = 0; round < 12; round++) begin
      configure($urandom_range(15), $urandom_range(5, 300));
      fork
        run_traffic(8000);
        begin
          wait_cycles($urandom_range(1000, 4000));
          contain_port($urandom_range(NUM_ROOT_PORTS - 1));
        end
      join
      drain();
    end
    if (model.timeouts == 0 || model.finals == 0 || model.unexpected == 0 || model.contained == 0 ||
        model.departures == 0 || model.kills == 0) begin
      fail("random traffic missed a kind of outcome");
    end
  endtask

  initial begin
    model = new();
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    tags_valid = 1'b0;
    tags_port = '0;
    end_ready_percent = 100;
    configure(383, 50_000);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    reset_dut(4);

    case (test_name)
      "cpl_timeout_same_cycle": test_cpl_timeout_same_cycle();
      "cpl_timeout_adjacent": test_cpl_timeout_adjacent();
      "timer_upset_expiry": test_timer_upset_expiry();
      "stamp_upset": test_stamp_upset();
      "tag_state_upset": test_tag_state_upset();
      "late_cpl_reuse": test_late_cpl_reuse();
      "all_tags_busy": test_all_tags_busy();
      "multi_cpl": test_multi_cpl();
      "mismatch_checks": test_mismatch_checks();
      "contain_ends_port": test_contain_ends_port();
      "timeout_bound": test_timeout_bound();
      "reset_mid": test_reset_mid();
      "random": test_random();
      "sweep_idle": test_sweep_idle();
      "alloc_back_to_back": test_alloc_back_to_back();
      "depart_expiry_same_cycle": test_depart_expiry_same_cycle();
      "depart_then_timeout": test_depart_then_timeout();
      "queued_wrap": test_queued_wrap();
      "purge_queued": test_purge_queued();
      "empty_frees_queued": test_empty_frees_queued();
      "drop_after_tags": test_drop_after_tags();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(8);
    $display("%s: %0d grants, %0d results, %0d ends (%0d timeouts, %0d by containment)", test_name,
             grants_seen, results_seen, ends_seen, model.timeouts, model.contained);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
