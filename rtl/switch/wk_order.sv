module wk_order
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           wk_order_if.order                            ord,
           wk_sched_if.voq                              sched,
           wk_credit_if.input_side                      credit     [NUM_PORTS],
           wk_blk_cfg_if.unit                           blk,
    input  logic                                        input_held,
    input  logic                   [     NUM_PORTS-1:0] rcb_128,
    output logic                   [NUM_ROOT_PORTS-1:0] stall_event
);

  localparam int WAIT_W = 16;
  localparam logic [PHASE_W-1:0] SELECT_PHASE = 2'd2;

  // per-voq counters
  logic      [NUM_PORTS-1:0][    STAMP_W-1:0]                    posted_in_q;
  logic      [NUM_PORTS-1:0][    STAMP_W-1:0]                    posted_out_q;
  logic      [NUM_PORTS-1:0][    STAMP_W-1:0]                    arrival_q;
  logic      [NUM_PORTS-1:0][   NUM_HASH-1:0][      STAMP_W-1:0] ido_count_q;
  logic      [NUM_PORTS-1:0][   NUM_HASH-1:0]                    ido_clear_q;
  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]                    peak_hdr_inf_q;
  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]                    peak_data_inf_q;
  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0][ HDR_CREDIT_W-1:0] peak_hdr_q;
  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0][DATA_CREDIT_W-1:0] peak_data_q;

  // head selection pipeline
  logic      [   NUM_SQ-1:0]                                     order_ok_q;
  logic      [   NUM_SQ-1:0]                                     next_ok_q;
  logic      [NUM_PORTS-1:0][            2:0]                    older_q;
  logic      [   NUM_SQ-1:0]                                     credit_ok;
  logic      [   NUM_SQ-1:0]                                     waiting;
  logic      [   NUM_SQ-1:0][     WAIT_W-1:0]                    wait_q;
  logic      [   NUM_SQ-1:0]                                     claim_q;
  logic      [NUM_PORTS-1:0]                                     sel_valid_q;
  wk_class_e [NUM_PORTS-1:0]                                     sel_cls_q;
  wk_mps_e   [NUM_PORTS-1:0]                                     sel_split_q;
  wk_need_t  [NUM_PORTS-1:0]                                     need_q;
  wk_need_t  [NUM_PORTS-1:0]                                     second_q;
  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0][   NEED_HDR_W-1:0] need_hdr;
  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0][  NEED_DATA_W-1:0] need_data;
  logic                                                          select;
  logic                                                          reinit;

  // posted departures, one cycle late
  logic                                                          out_valid_q;
  logic      [   PORT_W-1:0]                                     out_voq_q;
  logic      [          1:0][     TLPS_W-1:0]                    out_tlps_q;
  logic      [          1:0][ CELL_BEATS-1:0][       HASH_W-1:0] out_hash_q;

  assign select = sched.phase == SELECT_PHASE;
  assign reinit = ord.reinit;

  assign ord.posted_count = posted_in_q;
  assign ord.arrival_count = arrival_q;
  assign ord.sel_cls = sel_cls_q;
  assign ord.sel_split = sel_split_q;

  // The ID hash counters take posted departures a cycle late, which holds an
  // IDO head back for at most that cycle, because the hashes of a granted unit
  // come through the grant's sub-queue multiplexers. No grant meets a clear of
  // its VOQ, so a late departure never follows the clear.
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) out_valid_q <= 1'b0;
    else out_valid_q <= ord.posted_out;
    out_voq_q  <= ord.posted_out_voq;
    out_tlps_q <= ord.posted_out_tlps;
    out_hash_q <= ord.posted_out_hash;
  end

  // posted and arrival counters
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_counter
    logic clear;

    assign clear = reinit || (ord.clear && ord.clear_voq == PORT_W'(j));

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        posted_in_q[j]  <= '0;
        posted_out_q[j] <= '0;
        arrival_q[j]    <= '0;
      end else begin
        if (ord.posted_in && ord.posted_in_voq == PORT_W'(j))
          posted_in_q[j] <= posted_in_q[j] + 1'b1;
        if (ord.posted_out && ord.posted_out_voq == PORT_W'(j)) begin
          posted_out_q[j] <= posted_out_q[j] + STAMP_W'(ord.posted_out_tlps[0]) +
              STAMP_W'(ord.posted_out_tlps[1]);
        end
        if (ord.unit_in && ord.unit_in_voq == PORT_W'(j)) arrival_q[j] <= arrival_q[j] + 1'b1;
      end
    end

    // queued posted tlps per id hash
    for (genvar h = 0; h < NUM_HASH; h++) begin : g_hash
      logic [   TLPS_W:0] leaving;
      logic [STAMP_W-1:0] count_next;

      always_comb begin
        leaving = '0;
        if (out_valid_q && out_voq_q == PORT_W'(j)) begin
          for (int u = 0; u < 2; u++) begin
            for (int k = 0; k < CELL_BEATS; k++) begin
              if (TLPS_W'(k) < out_tlps_q[u] && out_hash_q[u][k] == HASH_W'(h))
                leaving = leaving + 1'b1;
            end
          end
        end
        count_next = ido_count_q[j][h] - STAMP_W'(leaving);
        if (ord.posted_in && ord.posted_in_voq == PORT_W'(j) &&
            ord.posted_in_hash == HASH_W'(h)) begin
          count_next = count_next + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
          ido_count_q[j][h] <= '0;
          ido_clear_q[j][h] <= 1'b1;
        end else begin
          ido_count_q[j][h] <= count_next;
          ido_clear_q[j][h] <= count_next == '0;
        end
      end
    end

    // The ledger shows the partner's whole advertisement before anything is
    // reserved, so the largest value seen since the port came up is it.
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_peak
      always_ff @(posedge clk) begin
        if (!rst_n || credit[j].blocked) begin
          peak_hdr_q[j][c]      <= '0;
          peak_data_q[j][c]     <= '0;
          peak_hdr_inf_q[j][c]  <= 1'b0;
          peak_data_inf_q[j][c] <= 1'b0;
        end else begin
          if (credit[j].avail[c].hdr > peak_hdr_q[j][c]) peak_hdr_q[j][c] <= credit[j].avail[c].hdr;
          if (credit[j].avail[c].data > peak_data_q[j][c]) begin
            peak_data_q[j][c] <= credit[j].avail[c].data;
          end
          if (credit[j].avail[c].hdr_inf) peak_hdr_inf_q[j][c] <= 1'b1;
          if (credit[j].avail[c].data_inf) peak_data_inf_q[j][c] <= 1'b1;
        end
      end

      assign ord.initial_credit[j][c] = '{
              hdr_inf: peak_hdr_inf_q[j][c],
              hdr: peak_hdr_q[j][c],
              data_inf: peak_data_inf_q[j][c],
              data: peak_data_q[j][c]
          };
    end
  end

  // ordering rules and age, every cycle
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_rules
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int S = j * NUM_CLASSES + c;

      logic [STAMP_W-1:0] behind;
      logic               stamp_ok;
      logic               ido_ok;
      logic [STAMP_W-1:0] next_behind;
      logic               next_stamp_ok;
      logic               next_ido_ok;

      assign behind = posted_out_q[j] - ord.head[S].stamp;
      assign stamp_ok = !behind[STAMP_W-1];
      assign ido_ok = ord.head[S].ido && ido_clear_q[j][ord.head[S].hash];

      assign next_behind = posted_out_q[j] - ord.next[S].stamp;
      assign next_stamp_ok = !next_behind[STAMP_W-1];
      assign next_ido_ok = ord.next[S].ido && ido_clear_q[j][ord.next[S].hash];

      // A host request never starts on lane 1, where the departure check does not look.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          order_ok_q[S] <= 1'b0;
          next_ok_q[S]  <= 1'b0;
        end else begin
          order_ok_q[S] <= ord.head[S].valid &&
              (c == int'(CLS_P) || ord.head[S].cont || ord.head[S].relax || stamp_ok || ido_ok);
          next_ok_q[S] <= ord.next[S].valid &&
              !(INPUT == HOST_PORT && c == int'(CLS_NP)) &&
              (c == int'(CLS_P) || ord.next[S].relax || next_stamp_ok || next_ido_ok);
        end
      end
    end

    // age flags, posted before non-posted, posted before completion and
    // non-posted before completion
    logic [STAMP_W-1:0] p_np;
    logic [STAMP_W-1:0] p_cpl;
    logic [STAMP_W-1:0] np_cpl;

    assign p_np   = ord.head[j*NUM_CLASSES+0].arrival - ord.head[j*NUM_CLASSES+1].arrival;
    assign p_cpl  = ord.head[j*NUM_CLASSES+0].arrival - ord.head[j*NUM_CLASSES+2].arrival;
    assign np_cpl = ord.head[j*NUM_CLASSES+1].arrival - ord.head[j*NUM_CLASSES+2].arrival;

    always_ff @(posedge clk) begin
      older_q[j] <= {np_cpl[STAMP_W-1], p_cpl[STAMP_W-1], p_np[STAMP_W-1]};
    end
  end

  // credits, claims and the choice of each voq's head, in phase 2
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_select
    logic      [NUM_CLASSES-1:0]                  candidate;
    logic      [NUM_CLASSES-1:0]                  claimed;
    logic      [NUM_CLASSES-1:0][ NEED_HDR_W-1:0] next_hdr;
    logic      [NUM_CLASSES-1:0][NEED_DATA_W-1:0] next_data;
    logic      [NUM_CLASSES-1:0]                  next_offer;
    logic      [NUM_CLASSES-1:0]                  locked;
    logic      [NUM_CLASSES-1:0]                  chosen;
    logic                                         any;
    wk_class_e                                    cls;
    logic      [            1:0]                  mps;

    assign mps = (credit[j].mps == MPS_128 || credit[j].mps == MPS_256) ? credit[j].mps : 2'd2;

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int S = j * NUM_CLASSES + c;

      wk_credit_t avail;
      logic       fits;

      // root-port inputs also wait for a free entry in the peer table of output j
      if (INPUT != HOST_PORT && c == CLS_NP) begin : g_peer
        assign avail = credit[j].peer_np;
      end else begin : g_link
        assign avail = credit[j].avail[c];
      end
      // completions cut at a 64-byte boundary may take one piece less
      assign need_hdr[j][c] = ord.head[S].need_hdr[mps] -
          NEED_HDR_W'(ord.head[S].short_rcb[mps] && !rcb_128[j]);
      assign need_data[j][c] = ord.head[S].need_data[mps];
      assign fits = (avail.hdr_inf || HDR_CREDIT_W'(need_hdr[j][c]) <= avail.hdr) &&
          (avail.data_inf || DATA_CREDIT_W'(need_data[j][c]) <= avail.data);
      assign claimed[c] = credit[j].claim_valid[c] && credit[j].claim_src[c] != PORT_W'(INPUT);
      assign credit_ok[S] = fits && !claimed[c];
      assign next_hdr[c] = ord.next[S].need_hdr[mps] -
          NEED_HDR_W'(ord.next[S].short_rcb[mps] && !rcb_128[j]);
      assign next_data[c] = ord.next[S].need_data[mps];
      assign next_offer[c] = next_ok_q[S] && ord.next[S].valid && !claimed[c];
      assign locked[c] = ord.head[S].valid && ord.head[S].cont;
      assign candidate[c] = order_ok_q[S] && ord.head[S].valid && !ord.head[S].cont && credit_ok[S];
      assign waiting[S] = ord.head[S].valid && !ord.head[S].cont && order_ok_q[S] && !credit_ok[S];
    end

    // oldest candidate wins unless a tlp is half across
    always_comb begin
      chosen[0] = candidate[0] && (!candidate[1] || older_q[j][0]) &&
          (!candidate[2] || older_q[j][1]);
      chosen[1] = candidate[1] && (!candidate[0] || !older_q[j][0]) &&
          (!candidate[2] || older_q[j][2]);
      chosen[2] = candidate[2] && !chosen[0] && !chosen[1];
      if (|locked) chosen = locked;
      any = |chosen;
      cls = chosen[0] ? CLS_P : (chosen[1] ? CLS_NP : CLS_CPL);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) begin
        sel_valid_q[j] <= 1'b0;
        sel_cls_q[j]   <= CLS_P;
        sel_split_q[j] <= MPS_128;
        need_q[j]      <= '0;
        second_q[j]    <= '0;
      end else if (select) begin
        sel_valid_q[j] <= any && credit[j].pool_ok && !credit[j].blocked && !input_held &&
            !ord.flushing[j] && ord.cells[j] != '0;
        sel_cls_q[j] <= cls;
        sel_split_q[j] <= wk_mps_e'(mps);
        need_q[j].valid <= any;
        need_q[j].cont <= |locked;
        need_q[j].cls <= cls;
        need_q[j].hdr <= (|locked) ? '0 : HDR_CREDIT_W'(need_hdr[j][cls]);
        need_q[j].data <= (|locked) ? '0 : DATA_CREDIT_W'(need_data[j][cls]);

        // The next cell of the head unit continues its tlp and needs no
        // credits. A head with one cell left offers the first cell of the
        // unit behind it instead, with that unit's own need, but only when the
        // class stays selected. The store keeps that unit in registers for the
        // registered class, which changes only at the end of this cycle.
        second_q[j] <= '0;
        second_q[j].cls <= cls;
        if (ord.head[j*NUM_CLASSES+int'(cls)].pair) begin
          second_q[j].valid <= any;
          second_q[j].cont  <= 1'b1;
        end else begin
          second_q[j].valid <= any && next_offer[cls] && cls == sel_cls_q[j];
          second_q[j].hdr   <= HDR_CREDIT_W'(next_hdr[cls]);
          second_q[j].data  <= DATA_CREDIT_W'(next_data[cls]);
        end
      end
    end

    // port state and pool space also close the weight at once
    assign sched.weight[j] = (sel_valid_q[j] && credit[j].pool_ok && !credit[j].blocked &&
                              !input_held) ? ord.cells[j] : '0;
    assign sched.need[j] = need_q[j];
    assign sched.need_second[j] = second_q[j];
  end

  // credit waits, claims and stall reports
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_wait
    localparam int J = s / NUM_CLASSES;
    localparam int C = s % NUM_CLASSES;

    logic [WAIT_W-1:0] wait_next;

    assign wait_next = wait_q[s] + WAIT_W'(wait_q[s] != '1);

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) begin
        wait_q[s]  <= '0;
        claim_q[s] <= 1'b0;
      end else begin
        if (ord.head_new[s] || !ord.head[s].valid || ord.head[s].cont) wait_q[s] <= '0;
        else if (select && waiting[s]) wait_q[s] <= wait_next;
        // Hold the claim while the head stays eligible, also once it fits. The grant comes
        // two timeslots after the selection, and a claim dropped earlier passes to another
        // waiting input, which then closes this head's weight before the match.
        if (select) begin
          claim_q[s] <= ord.head[s].valid && !ord.head[s].cont && order_ok_q[s] && !input_held &&
              wait_q[s] != '0 && WAIT_W'(blk.claim_wait) <= wait_q[s];
        end else if (!ord.head[s].valid || ord.head[s].cont || ord.head_new[s]) begin
          claim_q[s] <= 1'b0;
        end
      end
    end

    assign credit[J].claim_req[C][INPUT] = claim_q[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      stall_event <= '0;
    end else begin
      stall_event <= '0;
      for (int s = 0; s < NUM_SQ; s++) begin
        if (s / NUM_CLASSES < NUM_ROOT_PORTS && select && waiting[s] && blk.stall_limit != '0 &&
            wait_q[s] + 1'b1 == WAIT_W'(blk.stall_limit) && !ord.head_new[s]) begin
          stall_event[s/NUM_CLASSES] <= 1'b1;
        end
      end
    end
  end

endmodule
