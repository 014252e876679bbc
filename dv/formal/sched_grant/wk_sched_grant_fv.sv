module wk_sched_grant_fv
  import wk_pkg::*;
#(
    parameter int MATCH_W = WEIGHT_W + 4
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic       [  PHASE_W-1:0]                                phase,
    input logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               slot_match,
    input logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] weight,
    input wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need,
    input wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need_second,
    input wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0]               avail,
    input logic       [NUM_PORTS-1:0]                                pool_ok,
    input logic       [NUM_PORTS-1:0]                                pool_two,
    input logic       [NUM_PORTS-1:0]                                blocked,
    input logic       [NUM_PORTS-1:0]                                held,
    input wk_credit_t [NUM_PORTS-1:0]                                peer_np,
    input logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight,
    input logic       [   PORT_W-1:0]                                track_in,
    input logic       [   PORT_W-1:0]                                track_out
);

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  matrix_t                              grant_match;
  matrix_t                              grant_pair;
  logic     [NUM_PORTS-1:0]             grant_valid;
  logic     [NUM_PORTS-1:0][PORT_W-1:0] grant_out;
  logic     [NUM_PORTS-1:0]             grant_two;
  logic     [NUM_PORTS-1:0]             sel_valid;
  logic     [NUM_PORTS-1:0][PORT_W-1:0] sel_src;
  logic     [NUM_PORTS-1:0]             rsv_valid;
  logic     [NUM_PORTS-1:0][PORT_W-1:0] rsv_src;
  wk_need_t [NUM_PORTS-1:0]             rsv_need;
  wk_need_t [NUM_PORTS-1:0]             rsv_need_second;
  logic     [NUM_PORTS-1:0]             match_valid;
  logic     [NUM_PORTS-1:0][PORT_W-1:0] match_out;
  logic     [  MATCH_W-1:0]             match_weight;

  wk_sched_grant #(
      .MATCH_W(MATCH_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .slot_match     (slot_match),
      .weight         (weight),
      .need           (need),
      .need_second    (need_second),
      .avail          (avail),
      .pool_ok        (pool_ok),
      .pool_two       (pool_two),
      .blocked        (blocked),
      .held           (held),
      .peer_np        (peer_np),
      .used_weight    (used_weight),
      .grant_match    (grant_match),
      .grant_pair     (grant_pair),
      .grant_valid    (grant_valid),
      .grant_out      (grant_out),
      .grant_two      (grant_two),
      .sel_valid      (sel_valid),
      .sel_src        (sel_src),
      .rsv_valid      (rsv_valid),
      .rsv_src        (rsv_src),
      .rsv_need       (rsv_need),
      .rsv_need_second(rsv_need_second),
      .match_valid    (match_valid),
      .match_out      (match_out),
      .match_weight   (match_weight)
  );

  // reset in the first cycle, and a matching from stage b in every cycle
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  function automatic logic matching(input matrix_t match);
    logic [NUM_PORTS-1:0] column_seen;
    logic                 ok;
    column_seen = '0;
    ok = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int k = j + 1; k < NUM_PORTS; k++) ok &= !(match[i][j] && match[i][k]);
      end
      ok &= (match[i] & column_seen) == '0;
      column_seen |= match[i];
    end
    return ok;
  endfunction

  always_comb begin
    if (first) assume (!rst_n);
    assume (matching(slot_match));
    assume (track_in < PORT_W'(NUM_PORTS) && track_out < PORT_W'(NUM_PORTS));
  end

  always_ff @(posedge clk) begin
    if (!first) assume (track_in == $past(track_in) && track_out == $past(track_out));
  end

  // The credit class of a head and the rule that its need fits, written from
  // the ordering engine's description: posted and completion heads use the
  // link partner's credits, a non-posted head from a root port uses the peer
  // table's entries, and continuation cells were reserved with their first.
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

  // One pair, chosen by the solver, is checked against the rule. Every pair
  // has the same logic, so this covers all of them.
  logic may_grant;
  logic may_pair;

  always_comb begin
    wk_need_t   head;
    wk_need_t   second;
    wk_credit_t credit;
    int         hdr;
    int         data;
    head = need[track_in][track_out];
    second = need_second[track_in][track_out];
    credit = class_credit(int'(track_in), int'(track_out), head.cls);
    hdr = head.cont ? 0 : int'(head.hdr);
    data = head.cont ? 0 : int'(head.data);
    may_grant = phase == 2'd3 && slot_match[track_in][track_out] &&
        weight[track_in][track_out] != '0 && pool_ok[track_out] && !blocked[track_out] &&
        !held[track_in] && fits_credit(hdr, data, credit);
    if (!second.cont) begin
      hdr += int'(second.hdr);
      data += int'(second.data);
    end
    may_pair = may_grant && second.valid && second.cls == head.cls &&
        weight[track_in][track_out] >= WEIGHT_W'(2) && pool_two[track_out] &&
        fits_credit(hdr, data, credit);
  end

  // properties
  logic [NUM_PORTS-1:0] column_any;
  logic                 records_agree;

  always_comb begin
    records_agree = 1'b1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      column_any[j] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        column_any[j] |= grant_match[i][j];
        if (grant_match[i][j])
          records_agree &= sel_src[j] == PORT_W'(i) && rsv_src[j] == PORT_W'(i);
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      records_agree &= grant_valid[i] == |grant_match[i];
      records_agree &= grant_two[i] == |grant_pair[i];
      if (grant_valid[i]) records_agree &= grant_match[i][grant_out[i]];
    end
    records_agree &= sel_valid == column_any && rsv_valid == column_any;
  end

  always_ff @(posedge clk) begin
    if (!first && $past(rst_n)) begin
      a_matching : assert (matching(grant_match));
      a_revalidated : assert (grant_match[track_in][track_out] == $past(may_grant));
      a_pair_revalidated : assert (!grant_pair[track_in][track_out] || $past(may_pair));
      a_records : assert (records_agree);
    end
  end

endmodule
