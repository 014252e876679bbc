module wk_cpl_tracker
  import wk_pkg::*;
  import wk_cpl_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_tag_if.tracker    tag,
    wk_depart_if.tracker depart,
    wk_blk_cfg_if.unit   blk,
    wk_contain_if.unit   contain,
    wk_err_if.src        err    [NUM_ROOT_PORTS],
    wk_upset_if.src      upset,

    // voted time base, which also ages the peer tables
    output logic time_tick
);

  // tag store
  wk_tag_state_t    [NUM_TAGS-1:0]             state;
  logic             [NUM_TAGS-1:0]             departed;
  logic             [NUM_TAGS-1:0]             queued;
  logic             [NUM_TAGS-1:0]             purged;
  logic             [NUM_TAGS-1:0]             flushed;
  logic             [NUM_TAGS-1:0][TICK_W-1:0] stamp;
  wk_tag_req_t      [NUM_TAGS-1:0]             req;
  wk_tag_progress_t [NUM_TAGS-1:0]             progress;
  logic                                        state_disagree;
  logic                                        stamp_disagree;

  logic                                        alloc_go;
  wk_tag_index_t                               alloc_index;
  wk_tag_req_t                                 alloc_req;
  wk_tag_progress_t                            alloc_progress;
  logic             [  TICK_W-1:0]             alloc_stamp;

  logic                                        state_we;
  logic                                        depart_go;
  wk_tag_index_t                               depart_index;
  wk_tag_index_t                               state_index;
  wk_tag_state_t                               state_d;
  logic                                        progress_we;
  wk_tag_progress_t                            progress_d;

  wk_cpl_tracker_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_we      (alloc_go),
      .alloc_index   (alloc_index),
      .alloc_req     (alloc_req),
      .alloc_progress(alloc_progress),
      .alloc_stamp   (alloc_stamp),
      .state_we      (state_we),
      .state_index   (state_index),
      .state_d       (state_d),
      .progress_we   (progress_we),
      .progress_index(state_index),
      .progress_d    (progress_d),
      .depart_we     (depart_go),
      .depart_index  (depart_index),
      .enter_we      (tag.enter_valid),
      .enter_index   (tag.enter_index),
      .leave_we      (depart.check),
      .leave_index   (depart_index),
      .flushed       (flushed),
      .purge         (depart.purge),
      .empty         (depart.empty),
      .drop_we       (tag.drop_valid),
      .drop_index    (tag.drop_tag[TAG_INDEX_W-1:0]),
      .drop_gen      (tag.drop_tag[TAG_W-1:TAG_INDEX_W]),
      .state         (state),
      .departed      (departed),
      .queued        (queued),
      .purged        (purged),
      .stamp         (stamp),
      .req           (req),
      .progress      (progress),
      .state_disagree(state_disagree),
      .stamp_disagree(stamp_disagree)
  );

  // time base
  logic [TICK_W-1:0] now;
  logic              tick;
  logic              prescaler_disagree;
  logic              ticks_disagree;

  wk_cpl_tracker_time u_time (
      .clk               (clk),
      .rst_n             (rst_n),
      .prescale          (blk.prescale),
      .now               (now),
      .tick              (tick),
      .prescaler_disagree(prescaler_disagree),
      .ticks_disagree    (ticks_disagree)
  );

  // allocation
  typedef struct packed {
    logic          valid;
    wk_tag_index_t index;
    wk_tag_gen_t   gen;
  } pick_t;

  localparam pick_t PICK_RESET = '{valid: 1'b1, index: '0, gen: '0};

  pick_t                 pick;
  pick_t                 pick_any;
  pick_t                 pick_other;
  logic                  pick_disagree;
  logic  [ NUM_TAGS-1:0] free;
  logic  [TIMEOUT_W-1:0] timeout_ticks;

  assign tag.alloc_ready           = rst_n && pick.valid;
  assign tag.alloc_tag             = {pick.gen, pick.index};
  assign alloc_go                  = tag.alloc_valid && tag.alloc_ready;
  assign alloc_index               = pick.index;

  assign alloc_req.port            = tag.alloc_port;
  assign alloc_req.is_config       = tag.alloc_config;
  assign alloc_req.is_write        = tag.alloc_write;
  assign alloc_req.ctx             = tag.alloc_ctx;
  assign alloc_progress.remaining  = byte_count_value(tag.alloc_byte_count);
  assign alloc_progress.lower_addr = tag.alloc_lower_addr;

  assign time_tick                 = tick;

  // the stamp is one tick past the timeout because the current tick has partly gone
  assign timeout_ticks             = (blk.cpl_timeout == '0) ? TIMEOUT_W'(1) : blk.cpl_timeout;
  assign alloc_stamp               = now + TICK_W'(timeout_ticks) + TICK_W'(1);

  // lowest free tag, and the lowest other than the one offered, for a grant in this cycle
  always_comb begin
    pick_any   = '0;
    pick_other = '0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      free[index] = !state[index].valid && !queued[index];
    end
    for (int index = NUM_TAGS - 1; index >= 0; index--) begin
      if (free[index])
        pick_any = '{valid: 1'b1, index: wk_tag_index_t'(index), gen: state[index].gen};
      if (free[index] && wk_tag_index_t'(index) != pick.index) begin
        pick_other = '{valid: 1'b1, index: wk_tag_index_t'(index), gen: state[index].gen};
      end
    end
  end

  // the offered tag is registered, and triplicated because an upset index would grant a tag in use
  wk_tmr_reg #(
      .WIDTH      ($bits(pick_t)),
      .RESET_VALUE(PICK_RESET)
  ) u_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (alloc_go ? pick_other : pick_any),
      .q       (pick),
      .disagree(pick_disagree)
  );

  // completion lookups
  logic lookup_hold;
  logic lookup_go;

  assign tag.lookup_ready = rst_n && !lookup_hold;
  assign lookup_go        = tag.lookup_valid && tag.lookup_ready;

  logic                          last_valid;
  logic                          last_lookup_match;
  wk_tag_index_t                 last_index;
  wk_tag_state_t                 last_state;
  wk_tag_progress_t              last_progress;

  logic                          commit_valid;
  wk_tag_index_t                 commit_index;
  wk_tag_gen_t                   commit_gen;
  logic             [PORT_W-1:0] commit_port;
  logic                          commit_is_config;
  logic                          commit_is_write;
  logic             [ CTX_W-1:0] commit_ctx;
  logic                          commit_ahead_same;
  wk_tag_verdict_t               commit_verdict;
  wk_tag_progress_t              commit_next;
  wk_tag_verdict_t               commit_ahead_verdict;
  wk_tag_progress_t              commit_ahead_next;
  logic                          commit_use_ahead;

  wk_cpl_tracker_match u_match (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_go           (lookup_go),
      .lookup_tag          (tag.lookup_tag),
      .lookup_requester_id (tag.lookup_requester_id),
      .lookup_port         (tag.lookup_port),
      .lookup_status       (tag.lookup_status),
      .lookup_poisoned     (tag.lookup_poisoned),
      .lookup_byte_count   (tag.lookup_byte_count),
      .lookup_lower_addr   (tag.lookup_lower_addr),
      .lookup_length       (tag.lookup_length),
      .state               (state),
      .req                 (req),
      .progress            (progress),
      .last_valid          (last_valid),
      .last_index          (last_index),
      .last_state          (last_state),
      .last_progress       (last_progress),
      .commit_use_ahead    (commit_use_ahead),
      .commit_valid        (commit_valid),
      .commit_index        (commit_index),
      .commit_gen          (commit_gen),
      .commit_port         (commit_port),
      .commit_is_config    (commit_is_config),
      .commit_is_write     (commit_is_write),
      .commit_ctx          (commit_ctx),
      .commit_ahead_same   (commit_ahead_same),
      .commit_verdict      (commit_verdict),
      .commit_next         (commit_next),
      .commit_ahead_verdict(commit_ahead_verdict),
      .commit_ahead_next   (commit_ahead_next)
  );

  // sweeper
  logic          candidate_valid;
  wk_tag_index_t candidate_index;
  wk_tag_gen_t   candidate_gen;
  logic          candidate_timeout;
  logic          candidate_done;
  logic          sweep_disagree;

  wk_cpl_tracker_sweep u_sweep (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick             (tick),
      .now              (now),
      .tags_valid       (contain.tags_valid),
      .tags_port        (contain.tags_port),
      .tags_done        (contain.tags_done),
      .purge            (depart.purge),
      .drop             (tag.drop_valid),
      .purged           (purged),
      .state            (state),
      .stamp            (stamp),
      .req              (req),
      .alloc_we         (alloc_go),
      .alloc_index      (alloc_index),
      .candidate_valid  (candidate_valid),
      .candidate_index  (candidate_index),
      .candidate_gen    (candidate_gen),
      .candidate_timeout(candidate_timeout),
      .candidate_done   (candidate_done),
      .disagree         (sweep_disagree)
  );

  // commit stage, L3 and S2, checked against the voted tag state as it is now
  wk_tag_state_t    commit_state;
  wk_tag_verdict_t  commit_used;
  wk_tag_progress_t commit_used_next;
  logic             commit_match;
  wk_tag_state_t    candidate_state;
  logic             candidate_live;
  logic             end_go;

  assign commit_use_ahead = commit_ahead_same && last_lookup_match;
  assign commit_used = commit_use_ahead ? commit_ahead_verdict : commit_verdict;
  assign commit_used_next = commit_use_ahead ? commit_ahead_next : commit_next;
  assign commit_state = state[commit_index];
  assign commit_match     = commit_valid && commit_used.match && commit_state.valid && commit_state.gen == commit_gen;

  // a lookup always commits first, so a completion meeting the expiry of its tag wins and the
  // expiry finds the tag free in the next cycle
  assign candidate_state = state[candidate_index];
  assign candidate_live   = candidate_valid && candidate_state.valid && candidate_state.gen == candidate_gen;
  assign end_go = candidate_live && !commit_valid && tag.end_ready;
  assign candidate_done = end_go || !candidate_live;

  always_comb begin
    state_we    = 1'b0;
    state_index = commit_index;
    state_d     = '{valid: 1'b0, gen: commit_gen};
    progress_we = 1'b0;
    progress_d  = commit_used_next;
    if (commit_match) begin
      state_we    = commit_used.final_cpl;
      progress_we = !commit_used.final_cpl;
    end else if (end_go) begin
      state_we    = 1'b1;
      state_index = candidate_index;
      state_d     = '{valid: 1'b0, gen: candidate_gen + wk_tag_gen_t'(1)};
    end
  end

  // The flush of a port has discarded its requests in input 8 before the tags
  // step of its sequence starts.
  for (genvar index = 0; index < NUM_TAGS; index++) begin : g_flushed
    assign flushed[index] = contain.tags_valid && req[index].port == contain.tags_port;
  end

  // departure from input 8, in the commit stage
  wk_tag_gen_t   depart_gen;
  wk_tag_state_t depart_state;
  logic          depart_ended;

  assign depart_index = depart.tag[TAG_INDEX_W-1:0];
  assign depart_gen = depart.tag[TAG_W-1:TAG_INDEX_W];
  assign depart_state = state[depart_index];

  // an end or a final completion committing in this cycle wins, so the request is killed
  assign depart_ended = (end_go && candidate_index == depart_index) ||
      (commit_match && commit_used.final_cpl && commit_index == depart_index);
  assign depart.live = depart_state.valid && !departed[depart_index] &&
      depart_state.gen == depart_gen && !depart_ended;
  assign depart_go = depart.check && depart.live;

  // an end kept waiting by lookups stops new ones until it has gone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_hold       <= 1'b0;
      last_valid        <= 1'b0;
      last_lookup_match <= 1'b0;
    end else begin
      lookup_hold       <= candidate_live && commit_valid;
      last_valid        <= commit_match || end_go;
      last_lookup_match <= commit_match;
    end
  end

  always_ff @(posedge clk) begin
    last_index    <= state_index;
    last_state    <= state_we ? state_d : '{valid: 1'b1, gen: commit_gen};
    last_progress <= progress_d;
  end

  // results and end events
  assign tag.result_valid  = commit_valid;
  assign tag.result_match  = commit_match;
  assign tag.result_final  = commit_match && commit_used.final_cpl;
  assign tag.result_error  = commit_match && commit_used.error;
  assign tag.result_config = commit_is_config;
  assign tag.result_write  = commit_is_write;
  assign tag.result_ctx    = commit_ctx;

  assign tag.end_valid     = end_go;
  assign tag.end_tag       = {candidate_gen, candidate_index};
  assign tag.end_timeout   = candidate_timeout;
  assign tag.end_port      = req[candidate_index].port;
  assign tag.end_config    = req[candidate_index].is_config;
  assign tag.end_write     = req[candidate_index].is_write;
  assign tag.end_ctx       = req[candidate_index].ctx;

  // errors against the root port of the request or of the completer
  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_err
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        err[port].event_pulse <= '0;
      end else begin
        err[port].event_pulse <= '0;
        err[port].event_pulse[ERR_CPL_TIMEOUT] <=
            end_go && candidate_timeout && req[candidate_index].port == PORT_W'(port);
        err[port].event_pulse[ERR_UNEXPECTED_CPL] <= commit_valid && !commit_match && commit_port == PORT_W'(port);
      end
    end

    assign err[port].hdr_valid = 1'b0;
    assign err[port].hdr       = '0;
  end

  // upsets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upset.disagree <= '0;
    end else begin
      upset.disagree                     <= '0;
      upset.disagree[UPSET_PRESCALER]    <= prescaler_disagree;
      upset.disagree[UPSET_TIME_BASE]    <= ticks_disagree || sweep_disagree;
      upset.disagree[UPSET_EXPIRY_STAMP] <= stamp_disagree;
      upset.disagree[UPSET_TAG_STATE]    <= state_disagree || pick_disagree;
    end
  end

  // the tracker takes part in the last flush step only
  assign contain.flush_done    = '0;
  assign contain.reasm_done    = '0;
  assign contain.discard_pulse = '0;

endmodule
