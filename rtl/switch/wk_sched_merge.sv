module wk_sched_merge
  import wk_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [  PHASE_W-1:0]                              phase,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               grant_match,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               grant_pair,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               random_match,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               slot_match,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] net_weight,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               used_nonzero,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               merged_match,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               taken
);

  localparam int DELTA_W = WEIGHT_W + 2;
  localparam int SUM_W = WEIGHT_W + 5;

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  function automatic matrix_t square(input matrix_t step);
    matrix_t result;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        result[i][k] = 1'b0;
        for (int m = 0; m < NUM_PORTS; m++) result[i][k] |= step[i][m] && step[m][k];
      end
    end
    return result;
  endfunction

  // cells of a grant issued after the snapshot, at most the weight itself
  function automatic logic [1:0] granted(input logic [WEIGHT_W-1:0] cells, input logic first,
                                         input logic second);
    if (!first || cells == '0) return 2'd0;
    if (!second || cells == WEIGHT_W'(1)) return 2'd1;
    return 2'd2;
  endfunction

  matrix_t net_nonzero;
  matrix_t random_real;
  matrix_t same_component;
  logic    [NUM_PORTS-1:0][DELTA_W-1:0] delta;

  // An input applies its grant only from phase 1 on, so the weights of phase 0
  // still count the cells that the grant moves. Stage a samples them in a0.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        net_weight[i][j] = weight[i][j] -
            WEIGHT_W'(granted(weight[i][j], grant_match[i][j], grant_pair[i][j]));
        net_nonzero[i][j] = net_weight[i][j] != '0;
      end
    end
  end

  // b0: components of the union of S(t-1) and M(t)
  matrix_t prev_live;
  matrix_t random_live;
  matrix_t reach;

  // Two inputs are joined when an edge of one matching and an edge of the
  // other share an output. A path of the union is then an open cycle, so no
  // completion edges are needed and unrelated paths are never compared as one.
  // Edges of zero weight join nothing, because either half loses them anyway.
  always_comb begin
    prev_live   = slot_match & net_nonzero;
    random_live = random_match & net_nonzero;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        reach[i][k] = (i == k) || |(prev_live[i] & random_live[k]) ||
            |(random_live[i] & prev_live[k]);
      end
    end
    reach = square(square(square(reach)));
  end

  // The difference of input i is formed for each edge that M(t) may hold, and
  // for none, before M(t) picks one of them: M(t) is drawn by iteration 4 in
  // this same cycle, while S(t-1), the weights and the grants are known at its
  // start. The matchings share no row, so the pick is a one-hot select.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_delta
    logic [WEIGHT_W-1:0]                            prev_weight;
    logic [         1:0]                            prev_granted;
    logic [NUM_PORTS:0][         2:0][DELTA_W-1:0] term;
    logic [NUM_PORTS:0][DELTA_W-1:0]                choice;
    logic [ DELTA_W-1:0]                            total;

    always_comb begin
      prev_weight = '0;
      for (int j = 0; j < NUM_PORTS; j++) prev_weight |= slot_match[i][j] ? weight[i][j] : '0;
      prev_granted =
          granted(prev_weight, |(grant_match[i] & slot_match[i]), |(grant_pair[i] & slot_match[i]));

      // prev - random - prev_granted + random_granted, with ~random carrying
      // -1; term NUM_PORTS is an input that M(t) leaves unmatched
      for (int j = 0; j <= NUM_PORTS; j++) begin
        logic [WEIGHT_W-1:0] random_weight;
        logic [         1:0] random_granted;
        random_weight = (j < NUM_PORTS) ? weight[i][j%NUM_PORTS] : '0;
        random_granted = (j < NUM_PORTS) ? granted(random_weight, grant_match[i][j%NUM_PORTS],
                                                   grant_pair[i][j%NUM_PORTS]) : 2'd0;
        term[j][0] = DELTA_W'(prev_weight);
        term[j][1] = ~DELTA_W'(random_weight);
        term[j][2] = DELTA_W'(1) + DELTA_W'(random_granted) - DELTA_W'(prev_granted);
      end

    end

    always_comb begin
      total = (random_match[i] == '0) ? choice[NUM_PORTS] : '0;
      for (int j = 0; j < NUM_PORTS; j++) total |= random_match[i][j] ? choice[j] : '0;
    end

    for (genvar j = 0; j <= NUM_PORTS; j++) begin : g_choice
      wk_sched_sum #(
          .NUM  (3),
          .WIDTH(DELTA_W)
      ) u_delta (
          .operand(term[j]),
          .total  (choice[j])
      );
    end

    always_ff @(posedge clk) begin
      if (!rst_n) delta[i] <= '0;
      else if (phase == 2'd0) delta[i] <= total;
    end
  end

  // b1: keep the heavier half of every component, ties to the previous matching
  logic [NUM_PORTS-1:0] take_random;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_component
    logic [NUM_PORTS-1:0][SUM_W-1:0] term;
    logic [SUM_W-1:0] total;

    always_comb begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        term[k] = same_component[i][k] ? SUM_W'($signed(delta[k])) : '0;
      end
    end

    wk_sched_sum #(
        .NUM  (NUM_PORTS),
        .WIDTH(SUM_W)
    ) u_component (
        .operand(term),
        .total  (total)
    );

    assign take_random[i] = total[SUM_W-1];
  end

  matrix_t merged_next;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      merged_next[i] = (take_random[i] ? random_real[i] : slot_match[i]) & used_nonzero[i];
    end
  end

  // Stage a takes one cell off M(t-1) in its first iteration and off the
  // merged S(t-1) in the others: taken holds M(t-1) in phase 1, and S(t-1)
  // from phase 2 on, the same values as random_real and merged_match then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      random_real <= '0;
      same_component <= '0;
      used_weight <= '0;
      used_nonzero <= '0;
      merged_match <= '0;
      taken <= '0;
    end else if (phase == 2'd0) begin
      random_real <= random_match;
      taken <= random_match;
      same_component <= reach;
      used_weight <= net_weight;
      used_nonzero <= net_nonzero;
    end else if (phase == 2'd1) begin
      merged_match <= merged_next;
      taken <= merged_next;
    end
  end

endmodule
