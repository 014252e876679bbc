module wk_sched_grant
  import wk_pkg::*;
#(
    parameter int MATCH_W = WEIGHT_W + 4
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic       [  PHASE_W-1:0]                                phase,
    input  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               slot_match,
    input  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] weight,
    input  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need,
    input  wk_need_t   [NUM_PORTS-1:0][  NUM_PORTS-1:0]               need_second,
    input  wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0]               avail,
    input  logic       [NUM_PORTS-1:0]                                pool_ok,
    input  logic       [NUM_PORTS-1:0]                                pool_two,
    input  logic       [NUM_PORTS-1:0]                                blocked,
    input  logic       [NUM_PORTS-1:0]                                held,
    input  wk_credit_t [NUM_PORTS-1:0]                                peer_np,
    input  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0][WEIGHT_W-1:0] used_weight,
    output logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               grant_match,
    output logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]               grant_pair,
    output logic       [NUM_PORTS-1:0]                                grant_valid,
    output logic       [NUM_PORTS-1:0][     PORT_W-1:0]               grant_out,
    output logic       [NUM_PORTS-1:0]                                grant_two,
    output logic       [NUM_PORTS-1:0]                                sel_valid,
    output logic       [NUM_PORTS-1:0][     PORT_W-1:0]               sel_src,
    output logic       [NUM_PORTS-1:0]                                rsv_valid,
    output logic       [NUM_PORTS-1:0][     PORT_W-1:0]               rsv_src,
    output wk_need_t   [NUM_PORTS-1:0]                                rsv_need,
    output wk_need_t   [NUM_PORTS-1:0]                                rsv_need_second,
    output logic       [NUM_PORTS-1:0]                                match_valid,
    output logic       [NUM_PORTS-1:0][     PORT_W-1:0]               match_out,
    output logic       [  MATCH_W-1:0]                                match_weight
);

  function automatic logic [PORT_W-1:0] encode(input logic [NUM_PORTS-1:0] onehot);
    logic [PORT_W-1:0] index;
    index = '0;
    for (int k = 0; k < NUM_PORTS; k++) index |= onehot[k] ? PORT_W'(k) : '0;
    return index;
  endfunction

  function automatic logic fits(input logic [HDR_CREDIT_W:0] hdr,
                                input logic [DATA_CREDIT_W:0] data, input wk_credit_t credit);
    return (credit.hdr_inf || hdr <= {1'b0, credit.hdr}) &&
        (credit.data_inf || data <= {1'b0, credit.data});
  endfunction

  // b3: revalidate each output's pair against the current state
  logic     [NUM_PORTS-1:0][NUM_PORTS-1:0] column;
  logic     [NUM_PORTS-1:0]                valid_next;
  logic     [NUM_PORTS-1:0]                two_next;
  wk_need_t [NUM_PORTS-1:0]                need_next;
  wk_need_t [NUM_PORTS-1:0]                second_next;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic [WEIGHT_W-1:0] left;
      logic source_blocked;
      logic [HDR_CREDIT_W:0] first_hdr;
      logic [DATA_CREDIT_W:0] first_data;
      logic [HDR_CREDIT_W:0] both_hdr;
      logic [DATA_CREDIT_W:0] both_data;
      wk_need_t offered;
      wk_credit_t credit;

      left = '0;
      source_blocked = 1'b0;
      need_next[j] = '0;
      offered = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[j][i] = slot_match[i][j];
        left |= slot_match[i][j] ? weight[i][j] : '0;
        source_blocked |= slot_match[i][j] && held[i];
        need_next[j] |= slot_match[i][j] ? need[i][j] : '0;
        offered |= slot_match[i][j] ? need_second[i][j] : '0;
      end

      // both cells belong to one sub-queue, so one class covers them
      case (need_next[j].cls)
        CLS_P:   credit = avail[j][CLS_P];
        CLS_NP:  credit = slot_match[HOST_PORT][j] ? avail[j][CLS_NP] : peer_np[j];
        CLS_CPL: credit = avail[j][CLS_CPL];
        default: credit = '0;
      endcase

      // continuation cells were reserved with their first cell
      first_hdr = need_next[j].cont ? '0 : {1'b0, need_next[j].hdr};
      first_data = need_next[j].cont ? '0 : {1'b0, need_next[j].data};
      both_hdr = first_hdr + (offered.cont ? '0 : {1'b0, offered.hdr});
      both_data = first_data + (offered.cont ? '0 : {1'b0, offered.data});

      valid_next[j] = left != '0 && pool_ok[j] && !blocked[j] && !source_blocked &&
          fits(first_hdr, first_data, credit);
      two_next[j] = valid_next[j] && offered.valid && offered.cls == need_next[j].cls &&
          left >= WEIGHT_W'(2) && pool_two[j] && fits(both_hdr, both_data, credit);
      second_next[j] = two_next[j] ? offered : '0;
    end
  end

  // matched weight under the stage b weights
  logic [NUM_PORTS-1:0][MATCH_W-1:0] matched_term;
  logic [MATCH_W-1:0] matched_total;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      matched_term[i] = '0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        matched_term[i] |= slot_match[i][j] ? MATCH_W'(used_weight[i][j]) : '0;
      end
    end
  end

  wk_sched_sum #(
      .NUM  (NUM_PORTS),
      .WIDTH(MATCH_W)
  ) u_matched (
      .operand(matched_term),
      .total  (matched_total)
  );

  // registered in phase 3, visible in phase 0 only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_match <= '0;
      grant_pair <= '0;
      grant_valid <= '0;
      grant_out <= '0;
      grant_two <= '0;
      sel_valid <= '0;
      sel_src <= '0;
      rsv_valid <= '0;
      rsv_src <= '0;
      rsv_need <= '0;
      rsv_need_second <= '0;
      match_valid <= '0;
      match_out <= '0;
      match_weight <= '0;
    end else if (phase == 2'd3) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          grant_match[i][j] <= slot_match[i][j] && valid_next[j];
          grant_pair[i][j]  <= slot_match[i][j] && two_next[j];
        end
        grant_valid[i] <= |(slot_match[i] & valid_next);
        grant_two[i]   <= |(slot_match[i] & two_next);
        grant_out[i]   <= encode(slot_match[i]);
        match_valid[i] <= |slot_match[i];
        match_out[i]   <= encode(slot_match[i]);
      end
      sel_valid <= valid_next;
      rsv_valid <= valid_next;
      for (int j = 0; j < NUM_PORTS; j++) begin
        sel_src[j] <= encode(column[j]);
        rsv_src[j] <= encode(column[j]);
      end
      rsv_need <= need_next;
      rsv_need_second <= second_next;
      match_weight <= matched_total;
    end else begin
      grant_match <= '0;
      grant_pair <= '0;
      grant_valid <= '0;
      grant_two <= '0;
      sel_valid <= '0;
      rsv_valid <= '0;
      rsv_need_second <= '0;
      match_valid <= '0;
    end
  end

endmodule
