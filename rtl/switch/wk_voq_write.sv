module wk_voq_write
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         reinit,
    input logic                         init_done,
          wk_tlp_if.dst                 tlp_in,
    input logic         [NUM_PORTS-1:0] blocked,
    input logic         [ VOQ_CELL_W:0] free_cells,

    // free pool
    output logic                  pool_pop,
    input  logic                  pool_ok,
    input  logic [VOQ_CELL_W-1:0] pool_cell,

    // cell of a new small unit
    output logic                  unit_cell_ok,
    output logic [VOQ_CELL_W-1:0] unit_cell,
    input  logic                  unit_cell_take,

    // bank words of long tlps
    output logic [1:0]                 bank_push,
    output logic [1:0][VOQ_CELL_W-1:0] bank_addr,
    output logic [1:0][    BANK_W-1:0] bank_data,

    // next-cell links of long tlps
    output logic                  link_req,
    output logic [VOQ_CELL_W-1:0] link_addr,
    output logic [VOQ_CELL_W-1:0] link_data,
    input  logic                  link_ack,

    output logic       [CELL_BEATS-1:0][BEAT_W-1:0] stage,
    output wk_commit_t                              commit
);

  localparam int SPARE = MAX_TLP_CELLS;
  localparam int SPARE_W = $clog2(SPARE + 1);
  localparam int HOST_MARGIN = MAX_TLP_CELLS + 1;

  logic           [BEAT_INDEX_W-1:0]                 beat_q;
  logic                                              overflow_q;
  logic                                              resync_q;
  logic           [  CELL_BEATS-1:0][    BEAT_W-1:0] stage_q;
  logic           [      BEAT_W-1:0]                 pair0_q;
  logic           [      BEAT_W-1:0]                 pair1_q;
  logic           [  VOQ_CELL_W-1:0]                 cell_q;
  logic           [       SPARE-1:0][VOQ_CELL_W-1:0] spare_q;
  logic           [     SPARE_W-1:0]                 spare_count_q;
  logic           [     SPARE_W-1:0]                 used_q;
  logic                                              link_pending_q;
  logic           [  VOQ_CELL_W-1:0]                 link_addr_q;
  logic           [  VOQ_CELL_W-1:0]                 link_data_q;
  wk_commit_t                                        commit_q;

  logic                                              accept;
  logic           [BEAT_INDEX_W-1:0]                 beat;
  logic           [             1:0]                 quarter;
  logic                                              past_stage;
  logic                                              need_cell;
  logic                                              alloc;
  logic                                              alloc_from_pool;
  logic                                              alloc_fail;
  logic           [  VOQ_CELL_W-1:0]                 alloc_cell;
  logic                                              lost;
  logic           [     SPARE_W-1:0]                 used_next;
  logic           [       SPARE-1:0][VOQ_CELL_W-1:0] spare_grown;
  logic           [     SPARE_W-1:0]                 count_grown;
  logic           [     SPARE_W-1:0]                 shift;
  logic                                              consume;
  wk_commit_act_e                                    act;
  logic           [  VOQ_CELL_W-1:0]                 push_cell;

  // the host input admits at most one new tlp every two cycles
  if (INPUT == HOST_PORT) begin : g_host_ready
    logic hold_q;

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) hold_q <= 1'b0;
      else hold_q <= accept && tlp_in.sop && tlp_in.eop;
    end

    assign tlp_in.ready = rst_n && init_done && !reinit && !hold_q &&
        (beat_q != '0 || free_cells >= (VOQ_CELL_W + 1)'(HOST_MARGIN));
  end else begin : g_port_ready
    // a root port's ingress is held back by its credits, not by ready
    logic unused_free_cells;
    assign unused_free_cells = ^free_cells;
    assign tlp_in.ready = rst_n && init_done && !reinit;
  end

  // after a reinitialization the rest of a tlp in flight is dropped
  assign accept = tlp_in.valid && tlp_in.ready && (tlp_in.sop || !resync_q);
  assign beat = tlp_in.sop ? '0 : beat_q;
  assign quarter = beat[1:0];
  assign past_stage = beat >= BEAT_INDEX_W'(CELL_BEATS);
  assign lost = overflow_q && !tlp_in.sop;

  // a tlp that has not ended after four beats goes to cells of its own
  assign need_cell = accept && !lost &&
      ((beat == BEAT_INDEX_W'(CELL_BEATS - 1) && !tlp_in.eop) || (past_stage && quarter == 2'd0));
  assign alloc_fail = need_cell &&
      ((used_q == SPARE_W'(SPARE)) || (used_q >= spare_count_q && !pool_ok));
  assign alloc = need_cell && !alloc_fail;
  assign alloc_from_pool = alloc && used_q >= spare_count_q;
  assign alloc_cell = alloc_from_pool ? pool_cell : spare_q[used_q];
  assign used_next = used_q + SPARE_W'(alloc);

  // verdict at the last beat
  always_comb begin
    if (!tlp_in.good) act = ACT_DROP;
    else if (lost || alloc_fail || tlp_in.meta.dest >= PORT_W'(NUM_PORTS)) act = ACT_DISCARD;
    else if (blocked[tlp_in.meta.dest]) begin
      act = (tlp_in.meta.cls == CLS_NP && INPUT != HOST_PORT && !past_stage) ? ACT_CONVERT :
          ACT_DISCARD;
    end else if (tlp_in.meta.cls == CLS_NP && past_stage) act = ACT_DISCARD;
    else act = ACT_COMMIT;
  end

  // spare cells, of the tlp in flight or of a rejected one
  always_comb begin
    spare_grown = spare_q;
    count_grown = spare_count_q;
    if (alloc_from_pool) begin
      spare_grown[used_q] = pool_cell;
      count_grown = spare_count_q + 1'b1;
    end
  end

  assign consume = accept && tlp_in.eop && past_stage && act == ACT_COMMIT;
  assign unit_cell_ok = spare_count_q != '0 || pool_ok;
  assign unit_cell = (spare_count_q != '0) ? spare_q[0] : pool_cell;
  assign shift = consume ? used_next : SPARE_W'(unit_cell_take && spare_count_q != '0);
  assign pool_pop = alloc_from_pool || (unit_cell_take && spare_count_q == '0);

  always_ff @(posedge clk) begin
    for (int k = 0; k < SPARE; k++) begin
      spare_q[k] <= (SPARE_W'(k) + shift < SPARE_W'(SPARE)) ? spare_grown[SPARE_W'(k)+shift] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      spare_count_q <= '0;
      used_q        <= '0;
    end else begin
      spare_count_q <= count_grown - shift;
      if (accept && tlp_in.eop) used_q <= '0;
      else if (accept && tlp_in.sop) used_q <= SPARE_W'(alloc);
      else used_q <= used_next;
    end
  end

  // beats
  always_ff @(posedge clk) begin
    if (accept && beat < BEAT_INDEX_W'(CELL_BEATS)) stage_q[beat[1:0]] <= tlp_in.data;
    if (accept && past_stage && quarter == 2'd0) pair0_q <= tlp_in.data;
    if (accept && past_stage && quarter == 2'd2) pair1_q <= tlp_in.data;
    if (alloc) cell_q <= alloc_cell;
  end

  assign stage = stage_q;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) resync_q <= 1'b1;
    else if (tlp_in.valid && tlp_in.ready && tlp_in.sop) resync_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      beat_q     <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (accept) begin
        beat_q <= tlp_in.eop ? '0 : beat + 1'b1;
        if (tlp_in.sop) overflow_q <= alloc_fail;
        else if (alloc_fail) overflow_q <= 1'b1;
      end
    end
  end

  // bank words
  assign push_cell = (alloc) ? alloc_cell : cell_q;

  always_comb begin
    bank_push = '0;
    bank_addr = {push_cell, push_cell};
    bank_data = '0;
    if (accept && !lost && !alloc_fail) begin
      if (beat == BEAT_INDEX_W'(CELL_BEATS - 1) && !tlp_in.eop) begin
        bank_push = 2'b11;
        bank_data[0] = {stage_q[1], stage_q[0]};
        bank_data[1] = {tlp_in.data, stage_q[2]};
      end else if (past_stage) begin
        unique case (quarter)
          2'd0: begin
            bank_push[0] = tlp_in.eop;
            bank_data[0] = {{BEAT_W{1'b0}}, tlp_in.data};
          end
          2'd1: begin
            bank_push[0] = 1'b1;
            bank_data[0] = {tlp_in.data, pair0_q};
          end
          2'd2: begin
            bank_push[1] = tlp_in.eop;
            bank_data[1] = {{BEAT_W{1'b0}}, tlp_in.data};
          end
          default: begin
            bank_push[1] = 1'b1;
            bank_data[1] = {tlp_in.data, pair1_q};
          end
        endcase
      end
    end
  end

  // links are written behind the beats, one cell of the tlp at a time
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      link_pending_q <= 1'b0;
    end else if (alloc && past_stage) begin
      link_pending_q <= 1'b1;
    end else if (link_ack) begin
      link_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc && past_stage) begin
      link_addr_q <= cell_q;
      link_data_q <= alloc_cell;
    end
  end

  assign link_req  = link_pending_q;
  assign link_addr = link_addr_q;
  assign link_data = link_data_q;

  // commit, one cycle after the last beat
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      commit_q.valid <= 1'b0;
    end else begin
      commit_q.valid <= accept && tlp_in.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && tlp_in.eop) begin
      commit_q.act <= act;
      commit_q.diverted <= tlp_in.good && !lost && !alloc_fail &&
          tlp_in.meta.dest < PORT_W'(NUM_PORTS) && blocked[tlp_in.meta.dest];
      commit_q.long_tlp <= past_stage;
      commit_q.beats <= 3'(beat[1:0]) + 3'd1;
      commit_q.cells <= CELLS_W'(used_next);
      commit_q.first <= spare_grown[0];
      commit_q.last <= push_cell;
      commit_q.beat_valid <= CELL_BEATS'((5'd2 << quarter) - 5'd1);
      commit_q.beat_eop <= CELL_BEATS'(1) << quarter;
      commit_q.beat_bytes <= '0;
      commit_q.beat_bytes[quarter] <= tlp_in.nbytes[3:0];
      commit_q.meta <= tlp_in.meta;
    end
  end

  assign commit = commit_q;

endmodule
