module wk_cpl_tracker_store
  import wk_pkg::*;
  import wk_cpl_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation of a free tag
    input logic                          alloc_we,
    input wk_tag_index_t                 alloc_index,
    input wk_tag_req_t                   alloc_req,
    input wk_tag_progress_t              alloc_progress,
    input logic             [TICK_W-1:0] alloc_stamp,

    // commit of a lookup or an end
    input logic             state_we,
    input wk_tag_index_t    state_index,
    input wk_tag_state_t    state_d,
    input logic             progress_we,
    input wk_tag_index_t    progress_index,
    input wk_tag_progress_t progress_d,

    // departure of the request from input 8
    input logic          depart_we,
    input wk_tag_index_t depart_index,

    // request taken by input 8, and checked on its way out or flushed
    input logic                         enter_we,
    input wk_tag_index_t                enter_index,
    input logic                         leave_we,
    input wk_tag_index_t                leave_index,
    input logic          [NUM_TAGS-1:0] flushed,

    // input 8 reinitialized, so its queued requests are to be ended, or it
    // holds no request, so no index is still queued
    input logic purge,
    input logic empty,

    // request dropped toward a blocked port before it entered input 8
    input logic          drop_we,
    input wk_tag_index_t drop_index,
    input wk_tag_gen_t   drop_gen,

    // voted contents
    output wk_tag_state_t    [NUM_TAGS-1:0]             state,
    output logic             [NUM_TAGS-1:0]             departed,
    output logic             [NUM_TAGS-1:0]             queued,
    output logic             [NUM_TAGS-1:0]             purged,
    output logic             [NUM_TAGS-1:0][TICK_W-1:0] stamp,
    output wk_tag_req_t      [NUM_TAGS-1:0]             req,
    output wk_tag_progress_t [NUM_TAGS-1:0]             progress,

    output logic state_disagree,
    output logic stamp_disagree
);

  logic [NUM_TAGS-1:0] state_mismatch;
  logic [NUM_TAGS-1:0] departed_mismatch;
  logic [NUM_TAGS-1:0] queued_mismatch;
  logic [NUM_TAGS-1:0] purged_mismatch;
  logic [NUM_TAGS-1:0] stamp_mismatch;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    logic          alloc_hit;
    logic          state_hit;
    logic          enter_hit;
    logic          leave_hit;
    logic          drop_hit;
    wk_tag_state_t state_next;

    assign alloc_hit = alloc_we && alloc_index == wk_tag_index_t'(tag);
    assign state_hit = state_we && state_index == wk_tag_index_t'(tag);
    assign state_next = alloc_hit ? '{valid: 1'b1, gen: state[tag].gen} : state_d;
    assign enter_hit = enter_we && enter_index == wk_tag_index_t'(tag);
    assign drop_hit = drop_we && drop_index == wk_tag_index_t'(tag) && state[tag].valid &&
        state[tag].gen == drop_gen;
    assign leave_hit  = (leave_we && leave_index == wk_tag_index_t'(tag)) || flushed[tag] || purge ||
        empty;

    // valid and generation
    wk_tmr_reg #(
        .WIDTH($bits(wk_tag_state_t))
    ) u_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (alloc_hit || state_hit),
        .d       (state_next),
        .q       (state[tag]),
        .disagree(state_mismatch[tag])
    );

    // set when the request leaves input 8, cleared when the tag is granted again
    wk_tmr_reg #(
        .WIDTH(1)
    ) u_departed (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (alloc_hit || (depart_we && depart_index == wk_tag_index_t'(tag))),
        .d       (!alloc_hit),
        .q       (departed[tag]),
        .disagree(departed_mismatch[tag])
    );

    // A request that is still in input 8 keeps its index out of allocation, even
    // after its tag has ended, so no generation can come round to it again.
    wk_tmr_reg #(
        .WIDTH(1)
    ) u_queued (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (enter_hit || leave_hit),
        .d       (enter_hit),
        .q       (queued[tag]),
        .disagree(queued_mismatch[tag])
    );

    // A request that was queued when input 8 reinitialized, or dropped before
    // it entered, is ended by the sweeper. The mark stays until the index is
    // granted again.
    wk_tmr_reg #(
        .WIDTH(1)
    ) u_purged (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (alloc_hit || (purge && queued[tag] && state[tag].valid) || drop_hit),
        .d       (!alloc_hit),
        .q       (purged[tag]),
        .disagree(purged_mismatch[tag])
    );

    // expiry stamp in ticks
    wk_tmr_reg #(
        .WIDTH(TICK_W)
    ) u_stamp (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (alloc_hit),
        .d       (alloc_stamp),
        .q       (stamp[tag]),
        .disagree(stamp_mismatch[tag])
    );

    // request fields are read only while the tag is valid, so they need no reset
    always_ff @(posedge clk) begin
      if (alloc_hit) req[tag] <= alloc_req;
    end

    always_ff @(posedge clk) begin
      if (alloc_hit) progress[tag] <= alloc_progress;
      else if (progress_we && progress_index == wk_tag_index_t'(tag)) progress[tag] <= progress_d;
    end
  end

  assign state_disagree = |{state_mismatch, departed_mismatch, queued_mismatch, purged_mismatch};
  assign stamp_disagree = |stamp_mismatch;

endmodule
