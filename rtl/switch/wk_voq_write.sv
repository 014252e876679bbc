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
    input wk_mps_e      [NUM_PORTS-1:0] mps,
    input logic         [NUM_PORTS-1:0] rcb_128,

    // the host input takes no new tlp while held, and is quiet once the tlp
    // in progress has committed
    input  logic hold,
    output logic quiet,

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

  localparam int SPARE = SPLIT_CELLS;
  localparam int SPARE_W = $clog2(SPARE + 1);
  localparam int HOST_MARGIN = SPLIT_CELLS + 1;
  localparam int SKID_DEPTH = 32;

  typedef struct packed {
    logic [BEAT_W-1:0]   data;
    logic                sop;
    logic                eop;
    logic [NBYTES_W-1:0] nbytes;
    logic                good;
    wk_tlp_meta_t        meta;
  } beat_t;

  // a piece waiting for the verdict on its tlp
  typedef struct packed {
    logic [CELLS_W-1:0]         cells;
    logic [VOQ_CELL_W-1:0]      first;
    logic [VOQ_CELL_W-1:0]      last;
    logic [CELL_BEATS-1:0]      beat_valid;
    logic [CELL_BEATS-1:0]      beat_eop;
    logic [CELL_BEATS-1:0][3:0] beat_bytes;
    logic [NEED_DATA_W-1:0]     need_data;
    logic                       ret_hdr;
    logic [NEED_DATA_W-1:0]     ret_data;
  } piece_t;

  logic           [ BEAT_INDEX_W-1:0]                 beat_q;
  logic                                               overflow_q;
  logic                                               resync_q;
  logic           [   CELL_BEATS-1:0][    BEAT_W-1:0] stage_q;
  logic           [       BEAT_W-1:0]                 pair0_q;
  logic           [       BEAT_W-1:0]                 pair1_q;
  logic           [   VOQ_CELL_W-1:0]                 cell_q;
  logic           [        SPARE-1:0][VOQ_CELL_W-1:0] spare_q;
  logic           [      SPARE_W-1:0]                 spare_count_q;
  logic           [      SPARE_W-1:0]                 used_q;
  logic                                               link_pending_q;
  logic           [   VOQ_CELL_W-1:0]                 link_addr_q;
  logic           [   VOQ_CELL_W-1:0]                 link_data_q;
  wk_commit_t                                         commit_q;

  logic                                               accept;
  logic           [ BEAT_INDEX_W-1:0]                 beat;
  logic           [              1:0]                 quarter;
  logic                                               past_stage;
  logic                                               need_cell;
  logic                                               alloc;
  logic                                               alloc_from_pool;
  logic                                               alloc_fail;
  logic           [   VOQ_CELL_W-1:0]                 alloc_cell;
  logic                                               lost;
  logic           [      SPARE_W-1:0]                 used_next;
  logic           [        SPARE-1:0][VOQ_CELL_W-1:0] spare_grown;
  logic           [      SPARE_W-1:0]                 count_grown;
  logic           [      SPARE_W-1:0]                 shift;
  logic                                               consume;
  wk_commit_act_e                                     act;
  logic           [   VOQ_CELL_W-1:0]                 push_cell;

  // beats after the splitter
  logic                                               in_valid;
  logic                                               in_ready;
  logic           [       BEAT_W-1:0]                 in_data;
  logic                                               in_sop;
  logic                                               in_eop;
  // verilator lint_off UNUSEDSIGNAL
  // a full beat's 16 is kept as 0 in the four-bit byte count of a cell
  logic           [     NBYTES_W-1:0]                 in_nbytes;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               in_good;
  wk_tlp_meta_t                                       in_meta;
  logic                                               in_piece;
  logic                                               in_more;
  logic           [  NEED_DATA_W-1:0]                 in_need_data;
  logic                                               in_ret_hdr;
  logic           [  NEED_DATA_W-1:0]                 in_ret_data;
  logic                                               split_valid;
  logic                                               split_ready;
  beat_t                                              split_beat;
  logic                                               take_ready;

  // pieces of a split tlp
  piece_t         [   MAX_PIECES-1:0]                 piece_q;
  logic           [PIECE_INDEX_W-1:0]                 piece_count_q;
  logic           [PIECE_INDEX_W-1:0]                 issue_q;
  logic                                               issuing_q;
  logic                                               cont_q;
  logic           [      CELLS_W-1:0]                 piece_cells_q;
  logic           [   VOQ_CELL_W-1:0]                 piece_first_q;
  logic           [  NEED_DATA_W-1:0]                 ret_sum_q;
  logic                                               tlp_sop;
  logic                                               piece_mode;
  piece_t                                             piece_new;
  logic                                               split_commit;

  // The host input admits at most one new tlp every two cycles and is held
  // back by ready. A root port's ingress has no back-pressure, so its beats
  // pass a skid queue that holds what the link delivers while the splitter
  // adds the header beats of the pieces of a split tlp.
  if (INPUT == HOST_PORT) begin : g_host_ready
    logic hold_q;
    logic inside_q;
    logic admit;

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) begin
        hold_q   <= 1'b0;
        inside_q <= 1'b0;
      end else if (tlp_in.valid && tlp_in.ready) begin
        hold_q   <= tlp_in.sop && tlp_in.eop;
        inside_q <= !tlp_in.eop;
      end else begin
        hold_q <= 1'b0;
      end
    end

    assign admit = rst_n && init_done && !reinit && !hold_q &&
        (inside_q || (free_cells >= (VOQ_CELL_W + 1)'(HOST_MARGIN) && !hold));
    assign quiet = !inside_q && !in_piece && !cont_q && !issuing_q && !commit_q.valid;
    assign split_valid = tlp_in.valid && admit;
    assign tlp_in.ready = admit && split_ready;
    assign split_beat = '{
            data: tlp_in.data,
            sop: tlp_in.sop,
            eop: tlp_in.eop,
            nbytes: tlp_in.nbytes,
            good: tlp_in.good,
            meta: tlp_in.meta
        };

    logic unused_nullify;
    assign unused_nullify = tlp_in.nullify;
  end else begin : g_port_ready
    typedef struct packed {
      logic                sop;
      logic                eop;
      logic [NBYTES_W-1:0] nbytes;
      logic                good;
      wk_tlp_meta_t        meta;
    } side_t;

    logic skid_ready;
    logic [$clog2(SKID_DEPTH+1)-1:0] skid_count;
    logic [BEAT_W-1:0] skid_data;
    side_t side_in;
    side_t skid_side;

    logic unused_free_cells;
    logic unused_skid;
    logic side_ready;
    logic side_valid;
    logic [$clog2(SKID_DEPTH+1)-1:0] side_count;
    assign unused_free_cells = ^free_cells || hold;
    assign quiet = 1'b0;
    assign unused_skid = ^skid_count || ^side_count || side_ready || side_valid || tlp_in.nullify;

    assign side_in = '{
            sop: tlp_in.sop,
            eop: tlp_in.eop,
            nbytes: tlp_in.nbytes,
            good: tlp_in.good,
            meta: tlp_in.meta
        };

    // The beat data and its sideband sit in two queues that move together,
    // because one array of whole beats would exceed the synthesis flow's
    // 4,096-bit limit for a memory that is not a macro.
    wk_fifo #(
        .WIDTH(BEAT_W),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tlp_in.valid && init_done && !reinit),
        .in_ready (skid_ready),
        .in_data  (tlp_in.data),
        .out_valid(split_valid),
        .out_ready(split_ready),
        .out_data (skid_data),
        .count    (skid_count)
    );

    wk_fifo #(
        .WIDTH($bits(side_t)),
        .DEPTH(SKID_DEPTH)
    ) u_skid_side (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tlp_in.valid && init_done && !reinit),
        .in_ready (side_ready),
        .in_data  (side_in),
        .out_valid(side_valid),
        .out_ready(split_ready),
        .out_data (skid_side),
        .count    (side_count)
    );

    assign split_beat = '{
            data: skid_data,
            sop: skid_side.sop,
            eop: skid_side.eop,
            nbytes: skid_side.nbytes,
            good: skid_side.good,
            meta: skid_side.meta
        };

    assign tlp_in.ready = skid_ready && init_done && !reinit;
  end

  // pieces of a tlp above the egress mps
  wk_voq_split u_split (
      .clk          (clk),
      .rst_n        (rst_n),
      .reinit       (reinit),
      .mps          (mps),
      .rcb_128      (rcb_128),
      .in_valid     (split_valid),
      .in_ready     (split_ready),
      .in_data      (split_beat.data),
      .in_sop       (split_beat.sop),
      .in_eop       (split_beat.eop),
      .in_nbytes    (split_beat.nbytes),
      .in_good      (split_beat.good),
      .in_meta      (split_beat.meta),
      .out_valid    (in_valid),
      .out_ready    (in_ready),
      .out_data     (in_data),
      .out_sop      (in_sop),
      .out_eop      (in_eop),
      .out_nbytes   (in_nbytes),
      .out_good     (in_good),
      .out_meta     (in_meta),
      .out_piece    (in_piece),
      .out_more     (in_more),
      .out_need_data(in_need_data),
      .out_ret_hdr  (in_ret_hdr),
      .out_ret_data (in_ret_data)
  );

  // The pieces of a tlp commit one per cycle after its verdict, while the
  // beats of the next tlp are written. Only a last beat waits until the last
  // piece has committed, because it commits itself or records a piece. The
  // skid queue can close the gap that the ingress leaves after a one-beat
  // tlp, so the cycle after one takes no beat.
  logic one_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) one_beat_q <= 1'b0;
    else one_beat_q <= in_valid && in_ready && in_sop && in_eop;
  end

  assign take_ready = rst_n && !reinit && !(issuing_q && in_eop) && !one_beat_q;
  assign in_ready = take_ready;

  // after a reinitialization the rest of a tlp in flight is dropped
  assign tlp_sop = in_sop && !cont_q;
  assign piece_mode = in_piece;
  assign accept = in_valid && in_ready && (tlp_sop || !resync_q);
  assign beat = in_sop ? '0 : beat_q;
  assign quarter = beat[1:0];
  assign past_stage = beat >= BEAT_INDEX_W'(CELL_BEATS);
  assign lost = overflow_q && !tlp_sop;

  // A tlp that has not ended after four beats goes to cells of its own, and
  // so does every piece of a split tlp.
  assign need_cell = accept && !lost && (piece_mode ? quarter == 2'd0 :
      ((beat == BEAT_INDEX_W'(CELL_BEATS - 1) && !in_eop) || (past_stage && quarter == 2'd0)));
  assign alloc_fail = need_cell &&
      ((used_q == SPARE_W'(SPARE)) || (used_q >= spare_count_q && !pool_ok));
  assign alloc = need_cell && !alloc_fail;
  assign alloc_from_pool = alloc && used_q >= spare_count_q;
  assign alloc_cell = alloc_from_pool ? pool_cell : spare_q[used_q];
  assign used_next = used_q + SPARE_W'(alloc);

  // verdict at the last beat
  always_comb begin
    if (!in_good) act = ACT_DROP;
    else if (lost || alloc_fail || in_meta.dest >= PORT_W'(NUM_PORTS)) act = ACT_DISCARD;
    else if (blocked[in_meta.dest]) begin
      act = (in_meta.cls == CLS_NP && INPUT != HOST_PORT && !past_stage) ? ACT_CONVERT :
          ACT_DISCARD;
    end else if (in_meta.cls == CLS_NP && past_stage) act = ACT_DISCARD;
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

  assign split_commit = accept && in_eop && piece_mode && !in_more;
  assign consume = accept && in_eop && (past_stage || piece_mode) && !(piece_mode && in_more) &&
      act == ACT_COMMIT;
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
      if (accept && in_eop && !(piece_mode && in_more)) used_q <= '0;
      else if (accept && tlp_sop) used_q <= SPARE_W'(alloc);
      else used_q <= used_next;
    end
  end

  // beats
  always_ff @(posedge clk) begin
    if (accept && beat < BEAT_INDEX_W'(CELL_BEATS)) stage_q[beat[1:0]] <= in_data;
    if (accept && (past_stage || piece_mode) && quarter == 2'd0) pair0_q <= in_data;
    if (accept && (past_stage || piece_mode) && quarter == 2'd2) pair1_q <= in_data;
    if (alloc) cell_q <= alloc_cell;
  end

  // The beats of the next tlp overwrite the staging register while the pieces
  // commit, so the pieces show a copy of the last piece's header, from which
  // the tail takes the credit need and the completion report.
  logic [BEAT_W-1:0] piece_hdr_q;

  always_ff @(posedge clk) begin
    if (split_commit) piece_hdr_q <= (beat == '0) ? in_data : stage_q[0];
  end

  always_comb begin
    stage = stage_q;
    if (commit_q.valid && commit_q.piece) stage[0] = piece_hdr_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) resync_q <= 1'b1;
    else if (in_valid && in_ready && tlp_sop) resync_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      beat_q     <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (accept) begin
        beat_q <= in_eop ? '0 : beat + 1'b1;
        if (tlp_sop) overflow_q <= alloc_fail;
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
      if (!piece_mode && beat == BEAT_INDEX_W'(CELL_BEATS - 1) && !in_eop) begin
        bank_push = 2'b11;
        bank_data[0] = {stage_q[1], stage_q[0]};
        bank_data[1] = {in_data, stage_q[2]};
      end else if (past_stage || piece_mode) begin
        unique case (quarter)
          2'd0: begin
            bank_push[0] = in_eop;
            bank_data[0] = {{BEAT_W{1'b0}}, in_data};
          end
          2'd1: begin
            bank_push[0] = 1'b1;
            bank_data[0] = {in_data, pair0_q};
          end
          2'd2: begin
            bank_push[1] = in_eop;
            bank_data[1] = {{BEAT_W{1'b0}}, in_data};
          end
          default: begin
            bank_push[1] = 1'b1;
            bank_data[1] = {in_data, pair1_q};
          end
        endcase
      end
    end
  end

  // Links are written behind the beats, one cell of the tlp at a time. A
  // piece is a unit of its own, so its first cell needs no link.
  logic link_new;
  assign link_new = alloc && (piece_mode ? !in_sop : past_stage);

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      link_pending_q <= 1'b0;
    end else if (link_new) begin
      link_pending_q <= 1'b1;
    end else if (link_ack) begin
      link_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (link_new) begin
      link_addr_q <= cell_q;
      link_data_q <= alloc_cell;
    end
  end

  assign link_req  = link_pending_q;
  assign link_addr = link_addr_q;
  assign link_data = link_data_q;

  // pieces of a split tlp are kept until its verdict
  always_comb begin
    piece_new.cells = in_sop ? CELLS_W'(alloc) : piece_cells_q + CELLS_W'(alloc);
    piece_new.first = in_sop ? alloc_cell : piece_first_q;
    piece_new.last = push_cell;
    piece_new.beat_valid = CELL_BEATS'((5'd2 << quarter) - 5'd1);
    piece_new.beat_eop = CELL_BEATS'(1) << quarter;
    piece_new.beat_bytes = '0;
    piece_new.beat_bytes[quarter] = in_nbytes[3:0];
    piece_new.need_data = in_need_data;
    piece_new.ret_hdr = in_ret_hdr;
    piece_new.ret_data = in_ret_data;
  end

  always_ff @(posedge clk) begin
    if (accept && piece_mode) begin
      piece_cells_q <= piece_new.cells;
      piece_first_q <= piece_new.first;
    end
    if (accept && piece_mode && in_eop) piece_q[piece_count_q] <= piece_new;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      cont_q        <= 1'b0;
      piece_count_q <= '0;
      ret_sum_q     <= '0;
      issuing_q     <= 1'b0;
      issue_q       <= '0;
    end else begin
      if (accept && piece_mode && in_eop) begin
        cont_q <= in_more;
        if (in_more) begin
          piece_count_q <= piece_count_q + 1'b1;
          ret_sum_q     <= ret_sum_q + in_ret_data;
        end else begin
          ret_sum_q <= '0;
          if (act != ACT_COMMIT) piece_count_q <= '0;
        end
      end

      // the last piece sits at the index the count had at the verdict
      if (split_commit && act == ACT_COMMIT) begin
        issuing_q <= 1'b1;
        issue_q   <= PIECE_INDEX_W'(1);
      end else if (issuing_q) begin
        if (issue_q == piece_count_q) begin
          issuing_q     <= 1'b0;
          piece_count_q <= '0;
        end
        issue_q <= issue_q + 1'b1;
      end
    end
  end

  // commit, one cycle after the last beat, and one piece per cycle after that
  wk_commit_t   commit_next;
  wk_tlp_meta_t piece_meta_q;

  always_ff @(posedge clk) begin
    if (split_commit) piece_meta_q <= in_meta;
  end

  always_comb begin
    piece_t source;

    commit_next = commit_q;
    commit_next.valid = 1'b0;
    source = (split_commit && act == ACT_COMMIT) ? piece_q[0] : piece_q[issue_q];
    if (accept && in_eop && !(piece_mode && in_more) && !(piece_mode && act == ACT_COMMIT)) begin
      commit_next.valid = 1'b1;
      commit_next.act = act;
      commit_next.diverted = in_good && !lost && !alloc_fail &&
          in_meta.dest < PORT_W'(NUM_PORTS) && blocked[in_meta.dest];
      commit_next.long_tlp = past_stage || piece_mode;
      commit_next.beats = 3'(beat[1:0]) + 3'd1;
      commit_next.cells = CELLS_W'(used_next);
      commit_next.first = spare_grown[0];
      commit_next.last = push_cell;
      commit_next.beat_valid = CELL_BEATS'((5'd2 << quarter) - 5'd1);
      commit_next.beat_eop = CELL_BEATS'(1) << quarter;
      commit_next.beat_bytes = '0;
      commit_next.beat_bytes[quarter] = in_nbytes[3:0];
      commit_next.meta = in_meta;
      commit_next.piece = piece_mode;
      commit_next.need_data = '0;
      commit_next.ret_hdr = 1'b1;
      commit_next.ret_data = ret_sum_q + in_ret_data;
    end else if ((split_commit && act == ACT_COMMIT) || issuing_q) begin
      commit_next.valid = 1'b1;
      commit_next.act = ACT_COMMIT;
      commit_next.diverted = 1'b0;
      commit_next.long_tlp = 1'b1;
      commit_next.beats = 3'd4;
      commit_next.cells = source.cells;
      commit_next.first = source.first;
      commit_next.last = source.last;
      commit_next.beat_valid = source.beat_valid;
      commit_next.beat_eop = source.beat_eop;
      commit_next.beat_bytes = source.beat_bytes;
      commit_next.meta = split_commit ? in_meta : piece_meta_q;
      commit_next.piece = 1'b1;
      commit_next.need_data = source.need_data;
      commit_next.ret_hdr = source.ret_hdr;
      commit_next.ret_data = source.ret_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) commit_q.valid <= 1'b0;
    else commit_q.valid <= commit_next.valid;
    if (commit_next.valid) begin
      commit_q.act        <= commit_next.act;
      commit_q.diverted   <= commit_next.diverted;
      commit_q.long_tlp   <= commit_next.long_tlp;
      commit_q.beats      <= commit_next.beats;
      commit_q.cells      <= commit_next.cells;
      commit_q.first      <= commit_next.first;
      commit_q.last       <= commit_next.last;
      commit_q.beat_valid <= commit_next.beat_valid;
      commit_q.beat_eop   <= commit_next.beat_eop;
      commit_q.beat_bytes <= commit_next.beat_bytes;
      commit_q.meta       <= commit_next.meta;
      commit_q.piece      <= commit_next.piece;
      commit_q.need_data  <= commit_next.need_data;
      commit_q.ret_hdr    <= commit_next.ret_hdr;
      commit_q.ret_data   <= commit_next.ret_data;
    end
  end

  assign commit = commit_q;

endmodule
