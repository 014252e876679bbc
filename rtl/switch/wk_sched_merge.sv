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
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               used_nonzero,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               merged_match
);

  localparam int DELTA_W = WEIGHT_W + 2;
  localparam int SUM_W = WEIGHT_W + 5;

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  // unmatched inputs are paired with unmatched outputs in ascending order, so
  // the completed matching is a permutation with the real edges unchanged.
  function automatic matrix_t complete(input matrix_t match);
    logic [NUM_PORTS-1:0] in_free;
    logic [NUM_PORTS-1:0] out_free;
    logic [NUM_PORTS-1:0][PORT_W-1:0] in_rank;
    logic [NUM_PORTS-1:0][PORT_W-1:0] out_rank;
    matrix_t result;

    for (int i = 0; i < NUM_PORTS; i++) begin
      in_free[i]  = !(|match[i]);
      out_free[i] = 1'b1;
      for (int k = 0; k < NUM_PORTS; k++) out_free[i] &= !match[k][i];
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      in_rank[i]  = '0;
      out_rank[i] = '0;
      for (int k = 0; k < i; k++) begin
        in_rank[i]  = in_rank[i] + PORT_W'(in_free[k]);
        out_rank[i] = out_rank[i] + PORT_W'(out_free[k]);
      end
    end

    result = match;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (in_free[i] && out_free[j] && in_rank[i] == out_rank[j]) result[i][j] = 1'b1;
      end
    end
    return result;
  endfunction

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

  matrix_t                                              prev_perm;
  matrix_t                                              random_real;
  matrix_t                                              same_cycle;
  logic    [NUM_PORTS-1:0][  DELTA_W-1:0]               delta;

  // b0: exact weights, completed matching and cycle membership
  matrix_t                                              random_perm_next;
  matrix_t                                              reach;
  matrix_t                                              used_nonzero_next;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight_next;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        used_weight_next[i][j] = weight[i][j] -
            WEIGHT_W'(granted(weight[i][j], grant_match[i][j], grant_pair[i][j]));
        used_nonzero_next[i][j] = used_weight_next[i][j] != '0;
      end
    end

    random_perm_next = complete(random_match);

    // one step of the union walks input i to output pi(i) and back through sigma
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        reach[i][k] = (i == k) || |(random_perm_next[i] & prev_perm[k]);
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

  // b1: keep the heavier half of every cycle, ties to the previous matching
  logic [NUM_PORTS-1:0] take_random;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_cycle
    logic [NUM_PORTS-1:0][SUM_W-1:0] term;
    logic [SUM_W-1:0] total;

    always_comb begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        term[k] = same_cycle[i][k] ? SUM_W'($signed(delta[k])) : '0;
      end
    end

    wk_sched_sum #(
        .NUM  (NUM_PORTS),
        .WIDTH(SUM_W)
    ) u_cycle (
        .operand(term),
        .total  (total)
    );

    assign take_random[i] = total[SUM_W-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_perm <= '0;
      for (int i = 0; i < NUM_PORTS; i++) prev_perm[i][i] <= 1'b1;
      random_real  <= '0;
      same_cycle   <= '0;
      used_weight  <= '0;
      used_nonzero <= '0;
      merged_match <= '0;
    end else begin
      case (phase)
        2'd0: begin
          random_real  <= random_match;
          same_cycle   <= reach;
          used_weight  <= used_weight_next;
          used_nonzero <= used_nonzero_next;
        end
        2'd1: begin
          for (int i = 0; i < NUM_PORTS; i++) begin
            merged_match[i] <= (take_random[i] ? random_real[i] : slot_match[i]) & used_nonzero[i];
          end
        end
        2'd3: prev_perm <= complete(slot_match);
        default: ;
      endcase
    end
  end

endmodule
