module wk_sched
  import wk_pkg::*;
#(
    parameter int PERMS   = 4,
    parameter int MATCH_W = WEIGHT_W + 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
           wk_sched_if.sched                  voq        [NUM_PORTS],
           wk_credit_if.sched                 credit     [NUM_PORTS],
           wk_xbar_cfg_if.sched               xbar,
    output logic                [ PORT_W-1:0] grant_count,
    output logic                [ PORT_W-1:0] match_count,
    output logic                [MATCH_W-1:0] slot_weight
);

  logic       [  PHASE_W-1:0]                                phase;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] weight;
  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need;
  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need_second;
  wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0]               avail;
  logic       [NUM_PORTS-1:0]                                pool_ok;
  logic       [NUM_PORTS-1:0]                                pool_two;
  logic       [NUM_PORTS-1:0]                                blocked;
  logic       [NUM_PORTS-1:0]                                held;
  wk_credit_t [NUM_PORTS-1:0]                                peer_np;

  logic       [NUM_PORTS-1:0]                                grant_valid;
  logic       [NUM_PORTS-1:0][     PORT_W-1:0]               grant_out;
  logic       [NUM_PORTS-1:0]                                grant_two;
  logic       [NUM_PORTS-1:0]                                sel_valid;
  logic       [NUM_PORTS-1:0][     PORT_W-1:0]               sel_src;
  logic       [NUM_PORTS-1:0]                                rsv_valid;
  logic       [NUM_PORTS-1:0][     PORT_W-1:0]               rsv_src;
  wk_need_t   [NUM_PORTS-1:0]                                rsv_need;
  wk_need_t   [NUM_PORTS-1:0]                                rsv_need_second;

  // weights net of the grant asserted in this cycle, valid in phase 0
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] net_weight;

  // matchings, one-hot rows per input
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               random_match;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               merged_match;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               taken;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               slot_match;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               grant_match;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               grant_pair;

  // timeslot record, valid in the grant cycle
  logic       [    PERMS-1:0][  NUM_PORTS-1:0][  PORT_W-1:0] perm;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               used_nonzero;

  logic       [NUM_PORTS-1:0]                                match_valid;
  logic       [  MATCH_W-1:0]                                match_weight;

  // read only by the testbench and the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_PORTS-1:0][     PORT_W-1:0]               match_out;
  /* verilator lint_on UNUSEDSIGNAL */

  // timeslot phase
  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  // interface fan-in and fan-out
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign weight[i] = voq[i].weight;
    assign need[i] = voq[i].need;
    assign need_second[i] = voq[i].need_second;
    assign voq[i].grant_valid = grant_valid[i];
    assign voq[i].grant_out = grant_out[i];
    assign voq[i].grant_two = grant_two[i];
    assign voq[i].phase = phase;

    assign avail[i] = credit[i].avail;
    assign pool_ok[i] = credit[i].pool_ok;
    assign pool_two[i] = credit[i].pool_two;
    assign blocked[i] = credit[i].blocked;
    assign held[i] = credit[i].held;
    assign peer_np[i] = credit[i].peer_np;
    assign credit[i].rsv_valid = rsv_valid[i];
    assign credit[i].rsv_src = rsv_src[i];
    assign credit[i].rsv_need = rsv_need[i];
    assign credit[i].rsv_need_second = rsv_need_second[i];
  end

  assign xbar.sel_valid = sel_valid;
  assign xbar.sel_src   = sel_src;

  // block counters, presented in the grant cycle only
  always_comb begin
    grant_count = '0;
    match_count = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      grant_count += PORT_W'(grant_valid[i]);
      if (phase == '0) match_count += PORT_W'(match_valid[i]);
    end
  end

  assign slot_weight = (phase == '0) ? match_weight : '0;

  // permutations
  wk_sched_perm #(
      .PERMS(PERMS)
  ) u_perm (
      .clk  (clk),
      .rst_n(rst_n),
      .perm (perm)
  );

  // stage a
  wk_sched_iter #(
      .PERMS(PERMS)
  ) u_iter (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .net_weight  (net_weight),
      .taken       (taken),
      .perm        (perm),
      .random_match(random_match)
  );

  // stage b
  wk_sched_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .weight      (weight),
      .grant_match (grant_match),
      .grant_pair  (grant_pair),
      .random_match(random_match),
      .slot_match  (slot_match),
      .net_weight  (net_weight),
      .used_weight (used_weight),
      .used_nonzero(used_nonzero),
      .merged_match(merged_match),
      .taken       (taken)
  );

  wk_sched_fill u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .used_weight (used_weight),
      .merged_match(merged_match),
      .used_nonzero(used_nonzero),
      .slot_match  (slot_match)
  );

  wk_sched_grant #(
      .MATCH_W(MATCH_W)
  ) u_grant (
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

endmodule
