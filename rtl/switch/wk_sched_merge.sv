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
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               random_real,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               merged_match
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

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_delta
    logic [WEIGHT_W-1:0]              prev_weight;
    logic [WEIGHT_W-1:0]              random_weight;
    logic [         1:0]              prev_granted;
    logic [         1:0]              random_granted;
    logic [         2:0][DELTA_W-1:0] term;
    logic [ DELTA_W-1:0]              total;

    always_comb begin
      prev_weight   = '0;
      random_weight = '0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        prev_weight |= slot_match[i][j] ? weight[i][j] : '0;
        random_weight |= random_match[i][j] ? weight[i][j] : '0;
      end
      prev_granted =
          granted(prev_weight, |(grant_match[i] & slot_match[i]), |(grant_pair[i] & slot_match[i]));
      random_granted = granted(random_weight, |(grant_match[i] & random_match[i]),
                               |(grant_pair[i] & random_match[i]));

      // prev - random - prev_granted + random_granted, with ~random carrying -1
      term[0] = DELTA_W'(prev_weight);
      term[1] = ~DELTA_W'(random_weight);
      term[2] = DELTA_W'(1) + DELTA_W'(random_granted) - DELTA_W'(prev_granted);
    end

    wk_sched_sum #(
        .NUM  (3),
        .WIDTH(DELTA_W)
    ) u_delta (
        .operand(term),
        .total  (total)
    );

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      random_real <= '0;
      same_component <= '0;
      used_weight <= '0;
      used_nonzero <= '0;
      merged_match <= '0;
    end else if (phase == 2'd0) begin
      random_real <= random_match;
      same_component <= reach;
      used_weight <= net_weight;
      used_nonzero <= net_nonzero;
    end else if (phase == 2'd1) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        merged_match[i] <= (take_random[i] ? random_real[i] : slot_match[i]) & used_nonzero[i];
      end
    end
  end

endmodule
