module wk_cpl_tracker_chk
  import wk_pkg::*;
#(
    // cycles from the tick that reaches a stamp to the end event, with no end held back
    parameter int SWEEP_CYCLES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic              alloc_valid,
    input logic              alloc_ready,
    input logic [ TAG_W-1:0] alloc_tag,
    input logic [PORT_W-1:0] alloc_port,

    input logic                   enter_valid,
    input logic [TAG_INDEX_W-1:0] enter_index,
    input logic                   drop_valid,
    input logic [      TAG_W-1:0] drop_tag,

    input logic             lookup_valid,
    input logic             lookup_ready,
    input logic [TAG_W-1:0] lookup_tag,

    input logic result_valid,
    input logic result_match,
    input logic result_final,

    input logic             end_valid,
    input logic             end_ready,
    input logic [TAG_W-1:0] end_tag,
    input logic             end_timeout,

    input logic             depart_check,
    input logic [TAG_W-1:0] depart_tag,
    input logic             depart_live,
    input logic             depart_purge,
    input logic             depart_empty,

    input logic              tags_valid,
    input logic [PORT_W-1:0] tags_port,
    input logic              tags_done,
    input logic [      15:0] prescale,
    input logic [      23:0] cpl_timeout,

    input logic [NUM_UPSET_GROUPS-1:0] upset
);

  localparam int LOOKUP_LATENCY = 3;

  logic                                     alloc_go;
  logic                                     lookup_go;
  logic [      NUM_TAGS-1:0]                busy;
  logic [      NUM_TAGS-1:0][TAG_GEN_W-1:0] busy_gen;
  logic [LOOKUP_LATENCY-1:0]                lookup_pipe;
  logic [LOOKUP_LATENCY-1:0][    TAG_W-1:0] lookup_pipe_tag;
  logic [         TAG_W-1:0]                result_tag;
  logic [   TAG_INDEX_W-1:0]                alloc_index;
  logic [   TAG_INDEX_W-1:0]                end_index;
  logic [   TAG_INDEX_W-1:0]                result_index;
  logic                                     result_ends;
  logic [      NUM_TAGS-1:0]                departed;
  logic [   TAG_INDEX_W-1:0]                depart_index;
  logic                                     depart_go;
  logic [      NUM_TAGS-1:0]                queued;
  logic [      NUM_TAGS-1:0][   PORT_W-1:0] tag_port;

  assign alloc_go     = alloc_valid && alloc_ready;
  assign lookup_go    = lookup_valid && lookup_ready;
  assign result_tag   = lookup_pipe_tag[LOOKUP_LATENCY-1];
  assign alloc_index  = alloc_tag[TAG_INDEX_W-1:0];
  assign end_index    = end_tag[TAG_INDEX_W-1:0];
  assign result_index = result_tag[TAG_INDEX_W-1:0];
  assign result_ends  = result_valid && result_match && result_final;
  assign depart_index = depart_tag[TAG_INDEX_W-1:0];
  assign depart_go    = depart_check && depart_live;

  // tags granted and not yet ended, as seen on the interface
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      departed    <= '0;
      lookup_pipe <= '0;
    end else begin
      lookup_pipe <= {lookup_pipe[LOOKUP_LATENCY-2:0], lookup_go};
      if (result_ends) busy[result_index] <= 1'b0;
      if (end_valid) busy[end_index] <= 1'b0;
      if (alloc_go) busy[alloc_index] <= 1'b1;
      if (depart_go) departed[depart_index] <= 1'b1;
      if (alloc_go) departed[alloc_index] <= 1'b0;
    end
  end

  // Requests in input 8, which leave by the departure check, the flush of
  // their port or a reinitialization of input 8. Input 8 holding no request
  // leaves no index queued. A request dropped before it entered is ended like
  // one purged from input 8.
  logic [NUM_TAGS-1:0] purged;
  logic [TAG_INDEX_W-1:0] drop_index;

  assign drop_index = drop_tag[TAG_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      purged <= '0;
    end else begin
      for (int index = 0; index < NUM_TAGS; index++) begin
        if (tags_valid && tag_port[index] == tags_port) queued[index] <= 1'b0;
        if (depart_purge || depart_empty) queued[index] <= 1'b0;
        if (depart_purge && queued[index] && busy[index]) purged[index] <= 1'b1;
      end
      if (drop_valid && busy[drop_index] && busy_gen[drop_index] == drop_tag[TAG_W-1:TAG_INDEX_W])
        purged[drop_index] <= 1'b1;
      if (end_valid) purged[end_index] <= 1'b0;
      if (result_ends) purged[result_index] <= 1'b0;
      if (depart_check) queued[depart_index] <= 1'b0;
      if (enter_valid) queued[enter_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_go) tag_port[alloc_index] <= alloc_port;
  end

  always_ff @(posedge clk) begin
    lookup_pipe_tag <= {lookup_pipe_tag[LOOKUP_LATENCY-2:0], lookup_tag};
    if (alloc_go) busy_gen[alloc_index] <= alloc_tag[TAG_W-1:TAG_INDEX_W];
  end

  // timeout window of each granted tag, kept while the prescale is unchanged
  longint                cycle;
  longint                stall_cycles;
  longint                granted_at    [NUM_TAGS];
  longint                stall_at_grant[NUM_TAGS];
  longint                timeout_cycles[NUM_TAGS];
  longint                window_cycles [NUM_TAGS];
  logic   [NUM_TAGS-1:0] timed;
  logic   [        15:0] prescale_q;
  logic                  overdue;
  logic                  early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      stall_cycles <= 0;
      timed        <= '0;
    end else begin
      cycle <= cycle + 1;
      if (result_valid || !end_ready) stall_cycles <= stall_cycles + 1;
      if (prescale != prescale_q) timed <= '0;
      if (alloc_go) begin
        granted_at[alloc_index] <= cycle;
        stall_at_grant[alloc_index] <= stall_cycles;
        timeout_cycles[alloc_index] <= (longint'(prescale) + 1) *
            (cpl_timeout == 0 ? longint'(1) : longint'(cpl_timeout));
        window_cycles[alloc_index] <= longint'(prescale) + longint'(SWEEP_CYCLES);
        timed[alloc_index] <= prescale == prescale_q;
      end
    end
    prescale_q <= prescale;
  end

  always_comb begin
    overdue = 1'b0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      if (busy[index] && timed[index] && cycle - granted_at[index] >
          timeout_cycles[index] + window_cycles[index] + stall_cycles - stall_at_grant[index]) begin
        overdue = 1'b1;
      end
    end
    early = end_valid && end_timeout && timed[end_index] &&
        cycle - granted_at[end_index] < timeout_cycles[end_index];
  end

  // handshakes
  a_alloc_valid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ready)
  else $error("wk_cpl_tracker: alloc_valid raised without alloc_ready");

  a_end_valid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_ready)
  else $error("wk_cpl_tracker: end_valid raised without end_ready");

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid == lookup_pipe[LOOKUP_LATENCY-1])
  else $error("wk_cpl_tracker: result not three cycles after its lookup");

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(result_valid && end_valid))
  else $error("wk_cpl_tracker: result and end event in one cycle");

  // tags
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_go |-> !busy[alloc_index])
  else $error("wk_cpl_tracker: tag %0d granted while in use", alloc_index);

  a_grant_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_go |-> !queued[alloc_index])
  else $error("wk_cpl_tracker: tag %0d granted while its last request is in input 8", alloc_index);

  // an end that is no timeout comes from containment, the reinitialization of input 8 or a drop
  a_end_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_timeout |-> tags_valid || purged[end_index])
  else $error("wk_cpl_tracker: tag %0h ended with no reason", end_tag);

  a_drop_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> !queued[drop_index])
  else $error("wk_cpl_tracker: tag %0h dropped after it entered input 8", drop_tag);

  a_enter_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) enter_valid |-> busy[enter_index])
  else $error("wk_cpl_tracker: tag %0d entered input 8 while not in use", enter_index);

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> busy[end_index] && busy_gen[end_index] == end_tag[TAG_W-1:TAG_INDEX_W])
  else $error("wk_cpl_tracker: end event for tag %0h, which is not in use", end_tag);

  a_final_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_ends |-> busy[result_index] &&
      busy_gen[result_index] == result_tag[TAG_W-1:TAG_INDEX_W])
  else $error("wk_cpl_tracker: final completion for tag %0h, which is not in use", result_tag);

  a_match_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_match |-> busy[result_index])
  else $error("wk_cpl_tracker: completion matched tag %0h, which is not in use", result_tag);

  a_ended_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue)
  else $error("wk_cpl_tracker: a tag outlived its timeout and one sweep");

  a_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) !early)
  else $error("wk_cpl_tracker: tag %0h timed out early", end_tag);

  // departures from input 8
  a_depart_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      depart_go |-> busy[depart_index] &&
      busy_gen[depart_index] == depart_tag[TAG_W-1:TAG_INDEX_W])
  else $error("wk_cpl_tracker: tag %0h departed while not in use", depart_tag);

  a_depart_once :
  assert property (@(posedge clk) disable iff (!rst_n) depart_go |-> !departed[depart_index])
  else $error("wk_cpl_tracker: tag %0h departed twice", depart_tag);

  a_depart_or_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      depart_go |-> !(end_valid && end_index == depart_index) &&
      !(result_ends && result_index == depart_index))
  else $error("wk_cpl_tracker: tag %0h departed in the cycle it ended", depart_tag);

  // containment step
  a_done_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tags_done |-> tags_valid)
  else $error("wk_cpl_tracker: tags_done without tags_valid");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_done && tags_valid |=> tags_done || !tags_valid)
  else $error("wk_cpl_tracker: tags_done dropped while tags_valid held");

  a_upset_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      upset[UPSET_CONTAIN:UPSET_NEXT_TRANSMIT_SEQ] == '0)
  else $error("wk_cpl_tracker: disagreement reported for a group it does not own");

endmodule
