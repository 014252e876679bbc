module wk_sched_fill
  import wk_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic [  PHASE_W-1:0]                              phase,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               merged_match,
    input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               used_nonzero,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               slot_match
);

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;

  logic    [NUM_PORTS-1:0] top;
  logic    [NUM_PORTS-1:0] in_free;
  logic    [NUM_PORTS-1:0] out_free;
  matrix_t                 request;
  matrix_t                 rotated;
  matrix_t                 rotated_grant;
  matrix_t                 fill;

  // diagonal d1 comes before diagonal d2 in the wavefront order from the top diagonal
  matrix_t                 diagonal_before;

  always_comb begin
    for (int d1 = 0; d1 < NUM_PORTS; d1++) begin
      for (int d2 = 0; d2 < NUM_PORTS; d2++) begin
        diagonal_before[d1][d2] = 1'b0;
        for (int t = 0; t < NUM_PORTS; t++) begin
          if ((d1 + NUM_PORTS - t) % NUM_PORTS < (d2 + NUM_PORTS - t) % NUM_PORTS) begin
            diagonal_before[d1][d2] |= top[t];
          end
        end
      end
    end
  end

  // b1: order of the requests at every output and at every input, heavier
  // first and the earlier diagonal on equal weight
  matrix_t [NUM_PORTS-1:0] offer_first;
  matrix_t [NUM_PORTS-1:0] accept_first;
  matrix_t [NUM_PORTS-1:0] offer_first_next;
  matrix_t [NUM_PORTS-1:0] accept_first_next;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          offer_first_next[j][k][i] = k != i && (used_weight[k][j] > used_weight[i][j] ||
              (used_weight[k][j] == used_weight[i][j] &&
               diagonal_before[(j+NUM_PORTS-k)%NUM_PORTS][(j+NUM_PORTS-i)%NUM_PORTS]));
        end
      end
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int m = 0; m < NUM_PORTS; m++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          accept_first_next[i][m][j] = m != j && (used_weight[i][m] > used_weight[i][j] ||
              (used_weight[i][m] == used_weight[i][j] &&
               diagonal_before[(m+NUM_PORTS-i)%NUM_PORTS][(j+NUM_PORTS-i)%NUM_PORTS]));
        end
      end
    end
  end

  // b2: requests between unmatched ports
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_free[i]  = !(|merged_match[i]);
      out_free[i] = 1'b1;
      for (int k = 0; k < NUM_PORTS; k++) out_free[i] &= !merged_match[k][i];
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        request[i][j] = used_nonzero[i][j] && in_free[i] && out_free[j];
      end
    end
  end

  // one offer and accept round on the heaviest requests
  matrix_t                 offer;
  matrix_t                 accept;
  matrix_t                 wave_request;
  logic    [NUM_PORTS-1:0] in_accepted;
  logic    [NUM_PORTS-1:0] out_accepted;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        offer[i][j] = request[i][j];
        for (int k = 0; k < NUM_PORTS; k++) offer[i][j] &= !(request[k][j] && offer_first[j][k][i]);
      end
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        accept[i][j] = offer[i][j];
        for (int m = 0; m < NUM_PORTS; m++) accept[i][j] &= !(offer[i][m] && accept_first[i][m][j]);
      end
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      in_accepted[i]  = |accept[i];
      out_accepted[i] = 1'b0;
      for (int k = 0; k < NUM_PORTS; k++) out_accepted[i] |= accept[k][i];
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        wave_request[i][j] = request[i][j] && !in_accepted[i] && !out_accepted[j];
      end
    end
  end

  // columns are rotated so that the top diagonal becomes diagonal zero, which
  // lets one fixed wavefront serve every priority without a loop.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_PORTS; c++) begin
        rotated[i][c] = 1'b0;
        for (int d = 0; d < NUM_PORTS; d++) begin
          rotated[i][c] |= top[d] && wave_request[i][(c+d)%NUM_PORTS];
        end
      end
    end
  end

  // wavefront, one diagonal per step
  always_comb begin
    logic [NUM_PORTS-1:0] row_free;
    logic [NUM_PORTS-1:0] column_free;

    row_free = '1;
    column_free = '1;
    rotated_grant = '0;
    for (int step = 0; step < NUM_PORTS; step++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (rotated[i][(i+step)%NUM_PORTS] && row_free[i] && column_free[(i+step)%NUM_PORTS]) begin
          rotated_grant[i][(i+step)%NUM_PORTS] = 1'b1;
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (rotated_grant[i][(i+step)%NUM_PORTS]) begin
          row_free[i] = 1'b0;
          column_free[(i+step)%NUM_PORTS] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        fill[i][j] = 1'b0;
        for (int d = 0; d < NUM_PORTS; d++) begin
          fill[i][j] |= top[d] && rotated_grant[i][(j+NUM_PORTS-d)%NUM_PORTS];
        end
      end
    end
  end

  // registers of b1 and b2, and the diagonal rotation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top <= NUM_PORTS'(1);
      offer_first <= '0;
      accept_first <= '0;
      slot_match <= '0;
    end else if (phase == 2'd1) begin
      offer_first  <= offer_first_next;
      accept_first <= accept_first_next;
    end else if (phase == 2'd2) begin
      top <= {top[NUM_PORTS-2:0], top[NUM_PORTS-1]};
      slot_match <= merged_match | accept | fill;
    end
  end

endmodule
