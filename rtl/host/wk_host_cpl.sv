module wk_host_cpl
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completions of cpu requests from output 8
    input  logic                   cpl_valid,
    output logic                   cpl_ready,
    input  logic [     BEAT_W-1:0] cpl_data,
    input  logic                   cpl_sop,
    input  logic                   cpl_eop,
    input  logic [     PORT_W-1:0] cpl_src,
    input  logic                   cpl_ido,
    input  logic [            1:0] cpl_hash,
    input  logic [ORDER_SEQ_W-1:0] cpl_snap,
    output logic                   room,

    // writes of each input answered so far
    input logic [NUM_PORTS-1:0][ ORDER_SEQ_W-1:0]                  b_seq,
    input logic [NUM_PORTS-1:0][ORDER_HASHES-1:0][ORDER_SEQ_W-1:0] b_seq_hash,

    // completion lookup and tag end events
    output logic                    lookup_valid,
    input  logic                    lookup_ready,
    output logic [       TAG_W-1:0] lookup_tag,
    output logic [            15:0] lookup_requester_id,
    output logic [            15:0] lookup_completer_id,
    output logic [      PORT_W-1:0] lookup_port,
    output logic [             2:0] lookup_status,
    output logic                    lookup_poisoned,
    output logic [BYTE_COUNT_W-1:0] lookup_byte_count,
    output logic [             6:0] lookup_lower_addr,
    output logic [       LEN_W-1:0] lookup_length,
    input  logic                    result_valid,
    input  logic                    result_match,
    input  logic                    result_final,
    input  logic                    result_error,
    input  logic                    result_config,
    input  logic                    result_write,
    input  logic [             7:0] result_ctx,
    output logic                    end_ready,
    input  logic                    end_valid,
    input  logic                    end_config,
    input  logic                    end_write,
    input  logic [             7:0] end_ctx,

    // register and bus 0 configuration read data
    input  logic              mmio_valid,
    output logic              mmio_ready,
    input  logic [SLOT_W-1:0] mmio_slot,
    input  logic [      31:0] mmio_data,
    input  logic              mmio_error,

    // slot lookup
    output logic          [SLOT_W-1:0] slot,
    input  wk_host_slot_t              info,

    // read data of streaming slots toward r
    output logic                    st_valid,
    input  logic                    st_ready,
    output logic [  AXI_DATA_W-1:0] st_data,
    output logic [AXI_SUB_ID_W-1:0] st_id,
    output logic                    st_rlast,
    output logic [      SLOT_W-1:0] st_slot,
    output logic                    st_slot_last,

    // read data of buffered slots
    output logic                    wr_valid,
    input  logic                    wr_ready,
    output logic [RDBUF_ADDR_W-1:0] wr_addr,
    output logic [RDBUF_DATA_W-1:0] wr_data,

    // slot data complete or ended in error
    output logic              done_valid,
    output logic [SLOT_W-1:0] done_slot,
    output logic              done_error,
    output logic [       1:0] done_resp,

    // configuration write answered
    output logic                cfg_done,
    output logic [BENTRY_W-1:0] cfg_entry,
    output logic                cfg_error,

    // unexpected and poisoned completions
    output logic              err_unexpected,
    output logic              err_poisoned,
    output logic [BEAT_W-1:0] err_hdr,
    output logic [PORT_W-1:0] err_port
);

  // Output 8 may have started up to 10 beats (or TLPs) of earlier completions
  // and one largest completion of 33 beats when it sees room, so room is kept
  // for both on top of the start threshold.
  localparam int BEAT_HALF = 24;
  localparam int BEAT_DEPTH = 2 * BEAT_HALF;
  localparam int BEAT_ROOM = 4;
  localparam int ITEM_DEPTH = 24;
  localparam int ITEM_ROOM = 7;
  localparam int ITEM_COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int HALF_COUNT_W = $clog2(BEAT_HALF + 1);

  typedef struct packed {
    logic [PORT_W-1:0]      src;
    logic                   ido;
    logic [1:0]             hash;
    logic [ORDER_SEQ_W-1:0] snap;
  } order_t;

  localparam int ENTRY_W = BEAT_W + 1 + $bits(order_t);

  typedef enum logic [1:0] {
    ITEM_RESULT,
    ITEM_END,
    ITEM_MMIO
  } item_kind_e;

  typedef struct packed {
    item_kind_e  kind;
    logic        match;
    logic        final_cpl;
    logic        error;
    logic        cfg;
    logic        write;
    logic [7:0]  ctx;
    logic [31:0] data;
  } item_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FETCH,
    ST_DATA,
    ST_DROP,
    ST_TAIL,
    ST_DONE
  } state_e;

  logic                             beat_in_ready;
  logic                             beat_valid;
  logic                             beat_pop;
  logic          [      BEAT_W-1:0] beat_data;
  logic                             beat_eop;
  order_t                           beat_order;
  logic          [BEAT_COUNT_W-1:0] beat_count;
  logic          [HALF_COUNT_W-1:0] tail_count;
  logic          [HALF_COUNT_W-1:0] head_count;
  logic                             mid_valid;
  logic                             mid_ready;
  logic          [     ENTRY_W-1:0] mid_data;
  logic                             item_open;
  logic                             ordered;
  logic                             lookup_go;
  logic          [ITEM_COUNT_W-1:0] pending_q;
  logic          [ITEM_COUNT_W-1:0] item_count;
  logic                             item_push;
  item_t                            item_in;
  logic                             item_valid;
  logic                             item_pop;
  item_t                            item;
  logic                             item_space;
  logic                             mmio_push;

  state_e                           state_q;
  item_kind_e                       cur_kind_q;
  logic                             cur_final_q;
  logic                             cur_error_q;
  logic          [      SLOT_W-1:0] cur_ctx_q;
  logic          [            31:0] cur_data_q;

  // fields of the slot record that this path ignores are trimmed by synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  wk_host_slot_t                    info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [      BEAT_W-1:0] hold_q;
  logic          [      BEAT_W-1:0] low_q;
  logic          [             5:0] chunk_q;
  logic          [             5:0] chunks_q;
  logic          [             5:0] tlp_beats_q;
  logic                             ended_q;
  logic                             ended;
  logic          [             1:0] lane_q;
  logic          [     BEATS_W-1:0] first_q;
  logic          [      BEAT_W-1:0] hdr;
  logic          [      BEAT_W-1:0] window;
  logic          [  BEAT_BYTES-1:0] in_range;
  logic          [      BEAT_W-1:0] chunk;
  logic          [     BEATS_W-1:0] index;
  logic          [     BEATS_W-1:0] rel;
  logic                             last_chunk;
  logic                             beyond;
  logic                             has_next;
  logic                             advance;
  logic                             need_write;
  logic          [     BEATS_W-1:0] first_q_next;
  logic          [             1:0] lane_next;

  // header fields of the arriving completion
  always_comb begin
    lookup_tag          = cpl_tag(cpl_data);
    lookup_requester_id = cpl_requester_id(cpl_data);
    lookup_completer_id = cpl_completer_id(cpl_data);
    lookup_status       = cpl_status(cpl_data);
    lookup_poisoned     = tlp_ep(cpl_data);
    lookup_byte_count   = cpl_byte_count(cpl_data);
    lookup_lower_addr   = cpl_lower_address(cpl_data);
    lookup_length       = tlp_fmt(cpl_data) [1] ? tlp_length(cpl_data) : '0;
    lookup_port         = cpl_src;
  end

  // Every lookup has an item entry set aside for its result, and one more
  // is kept for an end event, because neither can be held back.
  assign item_space = ITEM_COUNT_W'(item_count + pending_q) < ITEM_COUNT_W'(ITEM_DEPTH - 1);
  assign lookup_valid = cpl_valid && cpl_sop && beat_in_ready && item_space;
  assign lookup_go = lookup_valid && lookup_ready;
  assign cpl_ready = beat_in_ready && (!cpl_sop || (item_space && lookup_ready));
  // End events and register reads are held back while completions may still
  // need the entries above ITEM_ROOM, so they can never stall output 8.
  assign item_open = ITEM_COUNT_W'(item_count + pending_q) <= ITEM_COUNT_W'(ITEM_ROOM);
  assign end_ready = rst_n && item_open;

  assign mmio_push = mmio_valid && !result_valid && !end_valid && item_open;
  assign mmio_ready = mmio_push;

  always_ff @(posedge clk) begin
    if (!rst_n) pending_q <= '0;
    else pending_q <= pending_q + ITEM_COUNT_W'(lookup_go) - ITEM_COUNT_W'(result_valid);
  end

  always_comb begin
    item_in           = '0;
    item_in.kind      = ITEM_MMIO;
    item_in.ctx       = 8'(mmio_slot);
    item_in.data      = mmio_data;
    item_in.error     = mmio_error;
    item_in.final_cpl = 1'b1;
    item_in.match     = 1'b1;
    if (result_valid) begin
      item_in.kind      = ITEM_RESULT;
      item_in.match     = result_match;
      item_in.final_cpl = result_final;
      item_in.error     = result_error;
      item_in.cfg       = result_config;
      item_in.write     = result_write;
      item_in.ctx       = result_ctx;
    end else if (end_valid) begin
      item_in.kind  = ITEM_END;
      item_in.error = 1'b1;
      item_in.cfg   = end_config;
      item_in.write = end_write;
      item_in.ctx   = end_ctx;
    end
  end

  assign item_push = result_valid || end_valid || mmio_push;

  // Output 8 starts a completion only while the whole of it and every beat
  // already on its way fit, so a stalled r channel holds back completions alone.
  assign room = rst_n && beat_count <= BEAT_COUNT_W'(BEAT_ROOM) &&
      ITEM_COUNT_W'(item_count + pending_q) <= ITEM_COUNT_W'(ITEM_ROOM);

  // two fifos in series keep each ring within the size kept in flops
  wk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BEAT_HALF)
  ) u_beat_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_valid && cpl_ready),
      .in_ready (beat_in_ready),
      .in_data  ({cpl_data, cpl_eop, cpl_src, cpl_ido, cpl_hash, cpl_snap}),
      .out_valid(mid_valid),
      .out_ready(mid_ready),
      .out_data (mid_data),
      .count    (tail_count)
  );

  wk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BEAT_HALF)
  ) u_beat_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mid_valid),
      .in_ready (mid_ready),
      .in_data  (mid_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data ({beat_data, beat_eop, beat_order}),
      .count    (head_count)
  );

  assign beat_count = BEAT_COUNT_W'(tail_count) + BEAT_COUNT_W'(head_count);
  assign err_port   = beat_order.src;

  // a completion waits for the b of every earlier write of its input
  always_comb begin
    logic [ORDER_SEQ_W-1:0] gap;
    gap = beat_order.ido ? b_seq_hash[beat_order.src][beat_order.hash] - beat_order.snap :
                           b_seq[beat_order.src] - beat_order.snap;
    ordered = !gap[ORDER_SEQ_W-1];
  end

  // space for every item is reserved before it can arrive
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
      .in_ready (),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item),
      .count    (item_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // processing of one item at a time
  assign hdr  = beat_data;
  assign slot = SLOT_W'(item.ctx);

  always_comb begin
    logic [BYTES_W-1:0] offset;
    logic [BYTES_W-1:0] count;
    count  = (cpl_byte_count(hdr) == '0) ? BYTES_W'(4096) : BYTES_W'(cpl_byte_count(hdr));
    offset = info.total - count + BYTES_W'(info.start_low);
    first_q_next = BEATS_W'(offset >> 4);
    lane_next    = offset[3:2];
  end

  assign has_next = chunk_q + 1'b1 < tlp_beats_q;
  assign window = info_q.replicate ? {4{hold_q[127:96]}} : dw_window(
      {has_next ? beat_data : '0, hold_q}, 3'd3 - 3'(lane_q)
  );

  // bytes of a memory read beat outside the requested bytes read as zero
  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      logic [BYTES_W-1:0] position;
      position = BYTES_W'({index, 4'(k)});
      in_range[k] = info_q.replicate || (position >= BYTES_W'(info_q.start_low) &&
                                       position < BYTES_W'(info_q.start_low) + info_q.total);
      chunk[8*k+:8] = in_range[k] ? window[8*k+:8] : 8'h00;
    end
  end
  assign index = first_q + BEATS_W'(chunk_q);
  assign rel = BEATS_W'(info_q.half0) + index;
  assign last_chunk = chunk_q + 1'b1 == chunks_q;
  assign beyond = index >= info_q.nbeats;
  assign ended = has_next ? beat_eop : ended_q;
  assign need_write = info_q.buffered && !beyond && (rel[0] || last_chunk);

  always_comb begin
    advance = 1'b0;
    if (state_q == ST_DATA && (!has_next || beat_valid)) begin
      if (beyond) advance = 1'b1;
      else if (info_q.buffered) advance = !need_write || wr_ready;
      else advance = st_ready;
    end
  end

  assign st_valid = state_q == ST_DATA && !info_q.buffered && !beyond && (!has_next || beat_valid);
  assign st_data = chunk;
  assign st_id = info_q.id;
  assign st_slot = SLOT_W'(cur_ctx_q);
  assign st_slot_last = index == info_q.nbeats - 1'b1;
  assign st_rlast = st_slot_last && info_q.rlast_en;

  assign wr_valid = state_q == ST_DATA && need_write && (!has_next || beat_valid);
  assign wr_addr = info_q.base + RDBUF_ADDR_W'(rel >> 1);
  assign wr_data = rel[0] ? {chunk, low_q} : {chunk, chunk};

  always_comb begin
    item_pop       = 1'b0;
    beat_pop       = 1'b0;
    done_valid     = 1'b0;
    done_slot      = SLOT_W'(cur_ctx_q);
    done_error     = 1'b0;
    done_resp      = RESP_SLVERR;
    cfg_done       = 1'b0;
    cfg_entry      = BENTRY_W'(item.ctx);
    cfg_error      = item.error;
    err_unexpected = 1'b0;
    err_poisoned   = 1'b0;
    err_hdr        = hdr;

    unique case (state_q)
      ST_IDLE: begin
        if (item_valid) begin
          unique case (item.kind)
            ITEM_END: begin
              item_pop = 1'b1;
              if (item.cfg && item.write) begin
                cfg_done = 1'b1;
              end else begin
                done_valid = 1'b1;
                done_slot  = slot;
                done_error = 1'b1;
                done_resp  = item.cfg ? RESP_OKAY : RESP_SLVERR;
              end
            end
            ITEM_RESULT: begin
              if (beat_valid && ordered) begin
                if (!item.match) begin
                  item_pop       = 1'b1;
                  err_unexpected = 1'b1;
                end else if (item.cfg && item.write) begin
                  item_pop = 1'b1;
                  cfg_done = 1'b1;
                end
              end
            end
            default: ;
          endcase
        end
      end
      ST_FETCH: begin
        item_pop = 1'b1;
        if (cur_kind_q == ITEM_RESULT) begin
          beat_pop = 1'b1;
          if (cur_error_q) begin
            done_valid   = 1'b1;
            done_error   = 1'b1;
            done_resp    = info.replicate ? RESP_OKAY : RESP_SLVERR;
            err_poisoned = tlp_ep(hdr);
          end
        end else if (cur_error_q) begin
          done_valid = 1'b1;
          done_error = 1'b1;
        end
      end
      ST_DATA: begin
        beat_pop = advance && has_next;
      end
      ST_DROP, ST_TAIL: begin
        beat_pop = beat_valid;
      end
      ST_DONE: begin
        done_valid = info_q.buffered;
      end
      default: ;
    endcase
  end

  // item state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (item_valid && item.kind == ITEM_RESULT && beat_valid && ordered) begin
            if (!item.match || (item.cfg && item.write)) state_q <= ST_DROP;
            else state_q <= ST_FETCH;
          end else if (item_valid && item.kind == ITEM_MMIO) begin
            state_q <= ST_FETCH;
          end
        end
        ST_FETCH: begin
          if (cur_error_q) state_q <= (cur_kind_q == ITEM_RESULT && !beat_eop) ? ST_DROP : ST_IDLE;
          else state_q <= ST_DATA;
        end
        ST_DATA: begin
          // a digest after the payload can fill one more beat
          if (advance && last_chunk) begin
            if (!ended) state_q <= ST_TAIL;
            else state_q <= cur_final_q ? ST_DONE : ST_IDLE;
          end
        end
        ST_DROP: begin
          if (beat_valid && beat_eop) state_q <= ST_IDLE;
        end
        ST_TAIL: begin
          if (beat_valid && beat_eop) state_q <= cur_final_q ? ST_DONE : ST_IDLE;
        end
        ST_DONE: state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      cur_kind_q  <= item.kind;
      cur_final_q <= item.final_cpl;
      cur_error_q <= item.error;
      cur_ctx_q   <= SLOT_W'(item.ctx);
      cur_data_q  <= item.data;
    end
    if (state_q == ST_FETCH) begin
      info_q  <= info;
      chunk_q <= '0;
      ended_q <= cur_kind_q != ITEM_RESULT || beat_eop;
      if (cur_kind_q == ITEM_RESULT) begin
        hold_q <= beat_data;
        first_q <= info.replicate ? '0 : first_q_next;
        lane_q <= info.replicate ? 2'd3 : lane_next;
        tlp_beats_q <= 6'((10'(tlp_length(hdr)) + 10'd3 + 10'd3) >> 2);
        chunks_q <= info.replicate ? 6'd1 : 6'((10'(lane_next) + 10'(tlp_length(
            hdr
        )) + 10'd3) >> 2);
      end else begin
        hold_q      <= {cur_data_q, 96'd0};
        first_q     <= '0;
        lane_q      <= 2'd3;
        tlp_beats_q <= 6'd1;
        chunks_q    <= 6'd1;
      end
    end
    if (advance) begin
      chunk_q <= chunk_q + 1'b1;
      if (has_next) begin
        hold_q  <= beat_data;
        ended_q <= beat_eop;
      end
      if (!rel[0]) low_q <= chunk;
    end
  end

endmodule
