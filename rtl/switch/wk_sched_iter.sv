module wk_sched_iter
  import wk_pkg::*;
#(
    parameter int PERMS = 4
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [  PHASE_W-1:0]                              phase,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] net_weight,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               net_nonzero,
    input  logic [    PERMS-1:0][NUM_PORTS-1:0][  PORT_W-1:0] perm,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               random_match
);

  localparam int SUM_W = WEIGHT_W + 5;
  localparam int TERMS = 2 * NUM_PORTS;

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] snapshot;
  matrix_t                                              snapshot_nonzero;
  matrix_t [    PERMS-1:0]                              order;
  matrix_t [    PERMS-1:0]                              order_next;
  logic    [NUM_PORTS-1:0]                              in_marked;
  logic    [NUM_PORTS-1:0]                              out_marked;
  matrix_t                                              kept;

  // a0: permutations as one-hot rows, position by output
  always_comb begin
    for (int k = 0; k < PERMS; k++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int j = 0; j < NUM_PORTS; j++) order_next[k][q][j] = perm[k][q] == PORT_W'(j);
      end
    end
  end

  // draw over the unmarked ports: the r-th unmarked input takes the r-th
  // unmarked output in the order of the current permutation
  logic    [NUM_PORTS-1:0]             position_free;
  logic    [NUM_PORTS-1:0][PORT_W-1:0] in_rank;
  logic    [NUM_PORTS-1:0][PORT_W-1:0] out_rank;
  matrix_t                             edges;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) position_free[q] = !(|(order[0][q] & out_marked));

    for (int a = 0; a < NUM_PORTS; a++) begin
      in_rank[a]  = '0;
      out_rank[a] = '0;
      for (int b = 0; b < a; b++) begin
        in_rank[a]  = in_rank[a] + PORT_W'(!in_marked[b]);
        out_rank[a] = out_rank[a] + PORT_W'(position_free[b]);
      end
    end

    for (int a = 0; a < NUM_PORTS; a++) begin
      edges[a] = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (!in_marked[a] && position_free[q] && in_rank[a] == out_rank[q]) begin
          edges[a] |= order[0][q];
        end
      end
    end
  end

  // edge weights and heavier-than matrix of the draw
  logic    [NUM_PORTS-1:0][WEIGHT_W-1:0] edge_weight;
  logic    [NUM_PORTS-1:0]               live;
  matrix_t                               heavier;

  always_comb begin
    for (int a = 0; a < NUM_PORTS; a++) begin
      edge_weight[a] = '0;
      live[a] = 1'b0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        edge_weight[a] |= edges[a][j] ? snapshot[a][j] : '0;
        live[a] |= edges[a][j] && snapshot_nonzero[a][j];
      end
    end

    // row b, column a: edge b is heavier than edge a, lower input first on ties
    for (int b = 0; b < NUM_PORTS; b++) begin
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (b > a) heavier[b][a] = edge_weight[b] > edge_weight[a];
        else if (b < a) heavier[b][a] = !(edge_weight[a] > edge_weight[b]);
        else heavier[b][a] = 1'b0;
      end
    end
  end

  // keep test
  logic [NUM_PORTS-1:0] keep;

  for (genvar a = 0; a < NUM_PORTS; a++) begin : g_keep
    logic [TERMS-1:0][SUM_W-1:0] term;
    logic [SUM_W-1:0] total;

    // lighter live edges, the edge itself included, enter as ~w + 1 with the +1
    // carried by its own one-bit term.
    always_comb begin
      for (int b = 0; b < NUM_PORTS; b++) begin
        if (!live[b]) begin
          term[b] = '0;
          term[NUM_PORTS+b] = '0;
        end else if (heavier[b][a]) begin
          term[b] = SUM_W'(edge_weight[b]);
          term[NUM_PORTS+b] = '0;
        end else begin
          term[b] = ~SUM_W'(edge_weight[b]);
          term[NUM_PORTS+b] = SUM_W'(1);
        end
      end
    end

    wk_sched_sum #(
        .NUM  (TERMS),
        .WIDTH(SUM_W)
    ) u_sum (
        .operand(term),
        .total  (total)
    );

    assign keep[a] = live[a] && total[SUM_W-1];
  end

  logic [NUM_PORTS-1:0] out_keep;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_keep[j] = 1'b0;
      for (int a = 0; a < NUM_PORTS; a++) out_keep[j] |= keep[a] && edges[a][j];
    end
  end

  // Iteration 4 is drawn in phase 0 of the next timeslot, from the marks and
  // the fourth permutation that A3 leaves behind, and is read there by B0.
  always_comb begin
    for (int a = 0; a < NUM_PORTS; a++) random_match[a] = live[a] ? edges[a] : kept[a];
  end

  // stage a registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot <= '0;
      snapshot_nonzero <= '0;
      order <= '0;
      in_marked <= '0;
      out_marked <= '0;
      kept <= '0;
    end else if (phase == 2'd0) begin
      snapshot <= net_weight;
      snapshot_nonzero <= net_nonzero;
      order <= order_next;
      in_marked <= '0;
      out_marked <= '0;
      kept <= '0;
    end else begin
      order[PERMS-2:0] <= order[PERMS-1:1];
      in_marked <= in_marked | keep;
      out_marked <= out_marked | out_keep;
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (keep[a]) kept[a] <= edges[a];
      end
    end
  end

endmodule
