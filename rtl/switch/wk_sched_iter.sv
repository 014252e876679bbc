module wk_sched_iter
  import wk_pkg::*;
#(
    parameter int PERMS  = 4,
    parameter int DRAW_W = 3
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [  PHASE_W-1:0]                              phase,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] net_weight,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               taken,
    input  logic [    PERMS-1:0][NUM_PORTS-1:0][  PORT_W-1:0] perm,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               random_match
);

  localparam int SUM_W = DRAW_W + 5;
  localparam int TERMS = 2 * NUM_PORTS;
  localparam logic [DRAW_W-1:0] DRAW_MAX = '1;

  // bit n of a difference code is set when the difference exceeds n - 2
  localparam int CODE_W = 4;

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;
  typedef logic [CODE_W-1:0] code_t;

  // difference code of a - b, and of b - a from the code of a - b
  function automatic code_t difference(input logic [DRAW_W-1:0] a, input logic [DRAW_W-1:0] b);
    code_t code;
    for (int n = 0; n < CODE_W; n++) begin
      code[n] = {1'b0, a} + (DRAW_W + 1)'(2) > {1'b0, b} + (DRAW_W + 1)'(n);
    end
    return code;
  endfunction

  function automatic code_t flip(input code_t code);
    code_t result;
    for (int n = 0; n < CODE_W; n++) result[n] = !code[CODE_W-1-n];
    return result;
  endfunction

  // Edge x goes ahead of edge y when its weight, one cell less where the
  // iteration subtracts one, is larger, or equal with the tie bit set.
  function automatic logic ahead(input code_t code, input logic taken_x, input logic taken_y,
                                 input logic tie);
    logic greater;
    logic equal_or_greater;
    case ({
      taken_x, taken_y
    })
      2'b10: begin
        greater = code[3];
        equal_or_greater = code[2];
      end
      2'b01: begin
        greater = code[1];
        equal_or_greater = code[0];
      end
      default: begin
        greater = code[2];
        equal_or_greater = code[1];
      end
    endcase
    return greater || (equal_or_greater && tie);
  endfunction

  // a0: snapshot saturated to the draw width, and its difference codes
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][   DRAW_W-1:0] draw_next;
  code_t   [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] row_code_next;
  code_t   [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] column_code_next;
  matrix_t [    PERMS-1:0]                               order_next;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        draw_next[i][j] = net_weight[i][j] > WEIGHT_W'(DRAW_MAX) ? DRAW_MAX : DRAW_W'(net_weight[i][j]);
      end
    end

    for (int k = 0; k < PERMS; k++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int j = 0; j < NUM_PORTS; j++) order_next[k][q][j] = perm[k][q] == PORT_W'(j);
      end
    end
  end

  // row a with outputs x < y, and column a with inputs x < y
  for (genvar a = 0; a < NUM_PORTS; a++) begin : g_code
    always_comb begin
      row_code_next[a] = '0;
      column_code_next[a] = '0;
      for (int x = 0; x < NUM_PORTS; x++) begin
        for (int y = x + 1; y < NUM_PORTS; y++) begin
          row_code_next[a][x][y] = difference(draw_next[a][x], draw_next[a][y]);
          column_code_next[a][x][y] = difference(draw_next[x][a], draw_next[y][a]);
        end
      end
    end
  end

  // stage a registers
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][   DRAW_W-1:0] draw_weight;
  code_t   [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] row_code;
  code_t   [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] column_code;
  matrix_t [    PERMS-2:0]                               later_order;
  matrix_t [NUM_PORTS-1:0]                               row_tie;
  matrix_t [NUM_PORTS-1:0]                               column_tie;
  logic    [NUM_PORTS-1:0]                               in_marked;
  logic    [NUM_PORTS-1:0]                               out_marked;
  matrix_t                                               kept;

  // Ties go to the smaller distance (position of j - i) mod 9, so that input i
  // prefers the output at its own position and a full tie draws the permutation.
  // The tie bits of the next iteration are registered from the permutation it
  // will use.
  matrix_t                                               source;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] distance;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] nearer_than;
  matrix_t [NUM_PORTS-1:0]                               row_tie_next;
  matrix_t [NUM_PORTS-1:0]                               column_tie_next;

  assign source = (phase == 2'd0) ? order_next[0] : later_order[0];

  // distance of edge (i, j) one-hot, and every distance below it
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_distance
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      for (genvar e = 0; e < NUM_PORTS; e++) begin : g_step
        assign distance[i][j][e] = source[(e+i)%NUM_PORTS][j];
        if (e == 0) begin : g_first
          assign nearer_than[i][j][e] = 1'b0;
        end else begin : g_rest
          assign nearer_than[i][j][e] = nearer_than[i][j][e-1] | distance[i][j][e-1];
        end
      end
    end
  end

  for (genvar a = 0; a < NUM_PORTS; a++) begin : g_tie
    always_comb begin
      row_tie_next[a] = '0;
      column_tie_next[a] = '0;
      for (int x = 0; x < NUM_PORTS; x++) begin
        for (int y = x + 1; y < NUM_PORTS; y++) begin
          row_tie_next[a][x][y] = |(distance[a][y] & nearer_than[a][x]);
          column_tie_next[a][x][y] = |(distance[y][a] & nearer_than[x][a]);
        end
      end
    end
  end

  // The first iteration takes one cell off the edges of M(t-1), as the guess
  // of the matching that stage b is still completing. The later ones take off
  // the merged S(t-1), registered by b1 in phase 1. The merge keeps the matching
  // to take off in a register of its own, so no phase decode comes before it.
  matrix_t                                            live;
  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0][DRAW_W-1:0] draw_now;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        live[i][j] = draw_weight[i][j] > DRAW_W'(taken[i][j]);
        draw_now[i][j] = draw_weight[i][j] - DRAW_W'(taken[i][j]);
      end
    end
  end

  // request and grant over the live edges between unmarked ports
  matrix_t candidate;
  matrix_t request;
  matrix_t edges;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        candidate[i][j] = live[i][j] && !in_marked[i] && !out_marked[j];
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_request
    always_comb begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        request[i][j] = candidate[i][j];
        for (int m = 0; m < NUM_PORTS; m++) begin
          if (m < j) begin
            request[i][j] &= !candidate[i][m] ||
                ahead(flip(row_code[i][m][j]), taken[i][j], taken[i][m], !row_tie[i][m][j]);
          end else if (m > j) begin
            request[i][j] &= !candidate[i][m] ||
                ahead(row_code[i][j][m], taken[i][j], taken[i][m], row_tie[i][j][m]);
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_grant
    always_comb begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        edges[i][j] = request[i][j];
        for (int k = 0; k < NUM_PORTS; k++) begin
          if (k < i) begin
            edges[i][j] &= !request[k][j] ||
                ahead(flip(column_code[j][k][i]), taken[i][j], taken[k][j], !column_tie[j][k][i]);
          end else if (k > i) begin
            edges[i][j] &= !request[k][j] ||
                ahead(column_code[j][i][k], taken[i][j], taken[k][j], column_tie[j][i][k]);
          end
        end
      end
    end
  end

  // edge weights and heavier-than matrix of the draw
  logic    [NUM_PORTS-1:0][DRAW_W-1:0] edge_weight;
  logic    [NUM_PORTS-1:0]             drawn;
  matrix_t                             heavier;

  always_comb begin
    for (int a = 0; a < NUM_PORTS; a++) begin
      edge_weight[a] = '0;
      for (int j = 0; j < NUM_PORTS; j++) edge_weight[a] |= edges[a][j] ? draw_now[a][j] : '0;
      drawn[a] = |edges[a];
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

    // lighter drawn edges, the edge itself included, enter as ~w + 1 with the
    // +1 carried by its own one-bit term.
    always_comb begin
      for (int b = 0; b < NUM_PORTS; b++) begin
        if (!drawn[b]) begin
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

    assign keep[a] = drawn[a] && total[SUM_W-1];
  end

  logic [NUM_PORTS-1:0] out_keep;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_keep[j] = 1'b0;
      for (int a = 0; a < NUM_PORTS; a++) out_keep[j] |= keep[a] && edges[a][j];
    end
  end

  // Iteration 4 is drawn in phase 0 of the next timeslot, from the marks, the
  // codes and the tie bits that A3 leaves behind, and is read there by B0.
  always_comb begin
    for (int a = 0; a < NUM_PORTS; a++) random_match[a] = kept[a] | edges[a];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draw_weight <= '0;
      row_code <= '0;
      column_code <= '0;
      later_order <= '0;
      row_tie <= '0;
      column_tie <= '0;
      in_marked <= '0;
      out_marked <= '0;
      kept <= '0;
    end else begin
      row_tie <= row_tie_next;
      column_tie <= column_tie_next;
      if (phase == 2'd0) begin
        draw_weight <= draw_next;
        row_code <= row_code_next;
        column_code <= column_code_next;
        later_order <= order_next[PERMS-1:1];
        in_marked <= '0;
        out_marked <= '0;
        kept <= '0;
      end else begin
        later_order[PERMS-3:0] <= later_order[PERMS-2:1];
        in_marked <= in_marked | keep;
        out_marked <= out_marked | out_keep;
        for (int a = 0; a < NUM_PORTS; a++) begin
          if (keep[a]) kept[a] <= edges[a];
        end
      end
    end
  end

endmodule
