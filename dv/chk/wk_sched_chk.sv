module wk_sched_chk
  import wk_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [  PHASE_W-1:0]                              phase,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               random_match,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               draw_edges,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               draw_candidate,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               merged_match,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               used_nonzero,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               slot_match,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               grant_match,
    input logic [NUM_PORTS-1:0]                              grant_valid,
    input logic [NUM_PORTS-1:0][   PORT_W-1:0]               grant_out,
    input logic [NUM_PORTS-1:0]                              sel_valid,
    input logic [NUM_PORTS-1:0][   PORT_W-1:0]               sel_src,
    input logic [NUM_PORTS-1:0]                              rsv_valid,
    input logic [NUM_PORTS-1:0][   PORT_W-1:0]               rsv_src,

    input wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0] need,
    input wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0] need_second,
    input wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] avail,
    input logic       [NUM_PORTS-1:0]                  pool_ok,
    input logic       [NUM_PORTS-1:0]                  pool_two,
    input logic       [NUM_PORTS-1:0]                  blocked,
    input logic       [NUM_PORTS-1:0]                  held,
    input wk_credit_t [NUM_PORTS-1:0]                  peer_np,
    input logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0] grant_pair
);

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  function automatic logic partial_permutation(input matrix_t match);
    logic [NUM_PORTS-1:0] column_seen;
    column_seen = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if ($countones(match[i]) > 1) return 1'b0;
      if (|(match[i] & column_seen)) return 1'b0;
      column_seen |= match[i];
    end
    return 1'b1;
  endfunction

  function automatic logic grants_agree(input matrix_t grant, input logic [NUM_PORTS-1:0] valid,
                                        input logic [NUM_PORTS-1:0][PORT_W-1:0] out,
                                        input logic [NUM_PORTS-1:0] column_valid,
                                        input logic [NUM_PORTS-1:0][PORT_W-1:0] column_src);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (valid[i] != |grant[i]) return 1'b0;
      if (valid[i] && !grant[i][out[i]]) return 1'b0;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic any;
      any = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) any |= grant[i][j];
      if (column_valid[j] != any) return 1'b0;
      if (column_valid[j] && !grant[column_src[j]][j]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // matchings
  assert property (@(posedge clk) disable iff (!rst_n) partial_permutation(random_match))
  else $error("random matching is not a partial permutation");

  assert property (@(posedge clk) disable iff (!rst_n) partial_permutation(draw_edges))
  else $error("draw of an iteration is not a partial permutation");

  assert property (@(posedge clk) disable iff (!rst_n) (draw_edges & ~draw_candidate) == '0)
  else $error("iteration drew an edge that is dead or touches a marked port");

  assert property (@(posedge clk) disable iff (!rst_n) partial_permutation(merged_match))
  else $error("merged matching is not a partial permutation");

  assert property (@(posedge clk) disable iff (!rst_n) partial_permutation(slot_match))
  else $error("timeslot matching is not a partial permutation");

  assert property (@(posedge clk) disable iff (!rst_n) partial_permutation(grant_match))
  else $error("grants are not a partial permutation");

  assert property (@(posedge clk) disable iff (!rst_n) (grant_match & ~slot_match) == '0)
  else $error("grant outside the timeslot matching");

  // merge and fill
  function automatic logic maximal(input matrix_t match, input matrix_t nonzero);
    logic [NUM_PORTS-1:0] in_used;
    logic [NUM_PORTS-1:0] out_used;
    out_used = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_used[i] = |match[i];
      out_used |= match[i];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (nonzero[i][j] && !in_used[i] && !out_used[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  matrix_t random_sampled;

  always_ff @(posedge clk) if (phase == 2'd0) random_sampled <= random_match;

  assert property (@(posedge clk) disable iff (!rst_n)
      phase == 2'd2 |-> (merged_match & ~(slot_match | random_sampled)) == '0)
  else $error("merged pair in neither S(t-1) nor M(t)");

  assert property (@(posedge clk) disable iff (!rst_n)
      phase == 2'd2 |-> (merged_match & ~used_nonzero) == '0)
  else $error("merged pair of zero weight");

  assert property (@(posedge clk) disable iff (!rst_n)
      phase == 2'd3 |-> (merged_match & ~slot_match) == '0)
  else $error("fill dropped a merged pair");

  assert property (@(posedge clk) disable iff (!rst_n)
      phase == 2'd3 |-> (slot_match & ~used_nonzero) == '0)
  else $error("timeslot matching holds a pair of zero weight");

  assert property (@(posedge clk) disable iff (!rst_n) phase == 2'd3 |-> maximal(
      slot_match, used_nonzero
  ))
  else $error("timeslot matching is not maximal over non-zero weights");

  // grants
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid != '0 |-> phase == 2'd0)
  else $error("grant outside phase 0");

  // weights of the revalidation cycle
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight_sampled;

  always_ff @(posedge clk) weight_sampled <= weight;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid[i] |-> weight_sampled[i][grant_out[i]] != '0)
    else $error("input %0d granted toward a zero weight", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) grants_agree(
      grant_match, grant_valid, grant_out, sel_valid, sel_src
  ))
  else $error("grant and crossbar selection disagree");

  assert property (@(posedge clk) disable iff (!rst_n) rsv_valid == sel_valid)
  else $error("reservation without a grant");

  assert property (@(posedge clk) disable iff (!rst_n) rsv_src == sel_src)
  else $error("reservation source differs from the crossbar selection");

  // Revalidation, written from the ordering engine's credit rules. Posted and
  // completion heads use the partner's credits, a non-posted head from a root
  // port the peer table's entries, and continuation cells need none.
  function automatic wk_credit_t class_credit(input int i, input int j, input wk_class_e cls);
    case (cls)
      CLS_P:   return avail[j][CLS_P];
      CLS_NP:  return (i == HOST_PORT) ? avail[j][CLS_NP] : peer_np[j];
      CLS_CPL: return avail[j][CLS_CPL];
      default: return '0;
    endcase
  endfunction

  function automatic logic fits_credit(input int hdr, input int data, input wk_credit_t credit);
    return (credit.hdr_inf || hdr <= int'(credit.hdr)) &&
        (credit.data_inf || data <= int'(credit.data));
  endfunction

  matrix_t may_grant;
  matrix_t may_pair;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        wk_need_t   head;
        wk_need_t   second;
        wk_credit_t credit;
        int         hdr;
        int         data;
        head = need[i][j];
        second = need_second[i][j];
        credit = class_credit(i, j, head.cls);
        hdr = head.cont ? 0 : int'(head.hdr);
        data = head.cont ? 0 : int'(head.data);
        may_grant[i][j] = phase == 2'd3 && slot_match[i][j] && weight[i][j] != '0 && pool_ok[j] &&
            !blocked[j] && !held[i] && fits_credit(hdr, data, credit);
        if (!second.cont) begin
          hdr += int'(second.hdr);
          data += int'(second.data);
        end
        may_pair[i][j] = may_grant[i][j] && second.valid && second.cls == head.cls &&
            weight[i][j] >= WEIGHT_W'(2) && pool_two[j] && fits_credit(hdr, data, credit);
      end
    end
  end

  a_revalidated :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> grant_match == $past(may_grant))
  else $error("grants differ from the pairs that pass revalidation");

  a_pair_revalidated :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> (grant_pair & ~$past(
      may_pair
  )) == '0)
  else $error("two-cell grant that fails revalidation");

  // phase counter
  assert property (@(posedge clk) $rose(rst_n) |-> phase == '0)
  else $error("phase not zero after reset");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> phase == $past(
      phase
  ) + 1'b1)
  else $error("phase counter skipped");

endmodule
