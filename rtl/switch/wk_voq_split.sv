module wk_voq_split
  import wk_pkg::*;
  import wk_voq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reinit,

    // mps and completion boundary of every output
    input wk_mps_e [NUM_PORTS-1:0] mps,
    input logic    [NUM_PORTS-1:0] rcb_128,

    // tlp stream from the ingress
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic         [  BEAT_W-1:0] in_data,
    input  logic                        in_sop,
    input  logic                        in_eop,
    input  logic         [NBYTES_W-1:0] in_nbytes,
    input  logic                        in_good,
    input  wk_tlp_meta_t                in_meta,

    // stream of whole tlps and pieces toward the store
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic         [  BEAT_W-1:0] out_data,
    output logic                        out_sop,
    output logic                        out_eop,
    output logic         [NBYTES_W-1:0] out_nbytes,
    output logic                        out_good,
    output wk_tlp_meta_t                out_meta,

    // piece accounting, valid at the last beat of each piece
    output logic                   out_piece,
    output logic                   out_more,
    output logic [NEED_DATA_W-1:0] out_need_data,
    output logic                   out_ret_hdr,
    output logic [NEED_DATA_W-1:0] out_ret_data
);

  localparam int DW_W = 32;
  localparam int BEAT_DW = 4;
  localparam int RING = 16;
  localparam int RING_PTR_W = 4;
  localparam int RING_COUNT_W = 5;
  localparam int LEN_DW_W = 11;
  localparam int PIECE_W = 8;
  localparam int ADDR_DW_W = 10;
  localparam int LA_DW_W = 5;
  localparam int BC_W = 13;

  typedef enum logic {
    S_PASS,
    S_PIECE
  } state_e;

  state_e state_q;

  // first beat decode
  logic [2:0] fmt;
  logic [4:0] tlp_kind;
  logic [LEN_DW_W-1:0] len_dw;
  logic [LEN_DW_W-1:0] split_dw;
  logic is_mwr;
  logic is_cpl;
  logic dest_ok;
  logic needs_split;

  assign fmt = tlp_fmt(in_data);
  assign tlp_kind = tlp_type(in_data);
  assign len_dw = (tlp_length(in_data) == '0) ? LEN_DW_W'(1024) : LEN_DW_W'(tlp_length(in_data));
  assign dest_ok = in_meta.dest < PORT_W'(NUM_PORTS);
  assign split_dw = dest_ok ? (LEN_DW_W'(32) << mps[in_meta.dest]) : LEN_DW_W'(1024);
  assign is_mwr = fmt[1] && !fmt[2] && tlp_kind == TYPE_MEM;
  assign is_cpl = fmt[1] && !fmt[2] && (tlp_kind == TYPE_CPL || tlp_kind == TYPE_CPL_LOCKED);

  // a tlp with a digest is never split, because its ecrc would no longer hold
  assign needs_split = (is_mwr || is_cpl) && !tlp_td(in_data) && len_dw > split_dw;

  // captured header
  logic         [      BEAT_W-1:0]           hdr_q;
  wk_tlp_meta_t                              meta_q;
  logic                                      hdr4_q;
  logic                                      cpl_q;
  logic         [     PIECE_W-1:0]           split_dw_q;
  logic         [    LEN_DW_W-1:0]           len_q;

  // piece plan
  logic         [     PIECE_W-1:0]           piece_dw_q;
  logic         [     PIECE_W-1:0]           piece_left_q;
  logic         [    LEN_DW_W-1:0]           rem_dw_q;
  logic                                      hdr_pending_q;
  logic                                      first_piece_q;
  logic         [   ADDR_DW_W-1:0]           addr_dw_q;
  logic         [     LA_DW_W-1:0]           la_dw_q;
  logic         [        BC_W-1:0]           bc_q;
  logic         [             1:0]           first_la_q;

  // input side
  logic         [    LEN_DW_W-1:0]           pay_left_q;
  logic                                      input_done_q;
  logic                                      good_q;
  logic                                      bad_q;

  // The payload ring holds four beats and takes a beat while it holds three
  // or fewer, so a whole beat can leave in the same cycle at any piece
  // alignment.
  logic         [        RING-1:0][DW_W-1:0] ring_q;
  logic         [  RING_PTR_W-1:0]           read_ptr_q;
  logic         [  RING_PTR_W-1:0]           write_ptr_q;
  logic         [RING_COUNT_W-1:0]           count_q;

  logic         [     BEAT_DW-1:0][DW_W-1:0] head_dw;

  always_comb begin
    for (int k = 0; k < BEAT_DW; k++) head_dw[k] = ring_q[read_ptr_q+RING_PTR_W'(k)];
  end

  // The first piece is planned from the header beat as it is captured, so
  // its header leaves in the next cycle. Memory writes are cut at multiples
  // of the mps. A completion knows only its address modulo 128, so its first
  // piece ends at the last completion boundary within one mps of its start.
  logic [ADDR_DW_W-1:0] start_addr_dw;
  logic [6:0] start_la;
  logic [PIECE_W-1:0] offset_dw;
  logic [PIECE_W-1:0] first_dw;
  logic [BC_W-1:0] start_bc;

  assign start_addr_dw = fmt[0] ? {in_data[115:112], in_data[127:122]} :
      {in_data[83:80], in_data[95:90]};
  assign start_la = cpl_lower_address(in_data);
  assign offset_dw = is_cpl ?
      PIECE_W'(start_la[6:2]) & (rcb_128[in_meta.dest] ? PIECE_W'(31) : PIECE_W'(15)) :
      PIECE_W'(start_addr_dw) & (PIECE_W'(split_dw) - 1'b1);
  assign first_dw = PIECE_W'(split_dw) - offset_dw;
  assign start_bc = (cpl_byte_count(in_data) == '0) ? BC_W'(4096) : BC_W'(cpl_byte_count(in_data));

  // next piece
  logic [PIECE_W-1:0] next_dw;
  logic last_piece;

  assign next_dw = (rem_dw_q > LEN_DW_W'(split_dw_q)) ? split_dw_q : PIECE_W'(rem_dw_q);
  assign last_piece = rem_dw_q == '0;

  // piece header
  logic [BEAT_W-1:0] piece_hdr;
  logic [3:0] first_be;
  logic [3:0] last_be;

  always_comb begin
    first_be = 4'hF;
    last_be  = 4'hF;
    if (first_piece_q) begin
      first_be = tlp_first_be(hdr_q);
      if (piece_dw_q == PIECE_W'(1)) last_be = 4'h0;
    end else if (last_piece) begin
      if (piece_dw_q == PIECE_W'(1)) begin
        first_be = tlp_last_be(hdr_q);
        last_be  = 4'h0;
      end else begin
        last_be = tlp_last_be(hdr_q);
      end
    end

    piece_hdr = hdr_q;
    {piece_hdr[17:16], piece_hdr[31:24]} = LEN_W'(piece_dw_q);
    if (cpl_q) begin
      {piece_hdr[51:48], piece_hdr[63:56]} = bc_q[BYTE_COUNT_W-1:0];
      if (!first_piece_q) piece_hdr[94:88] = {la_dw_q, 2'b00};
    end else begin
      piece_hdr[59:56] = first_be;
      piece_hdr[63:60] = last_be;
      if (hdr4_q) {piece_hdr[115:112], piece_hdr[127:122]} = addr_dw_q;
      else {piece_hdr[83:80], piece_hdr[95:90]} = addr_dw_q;
    end
    if (!hdr4_q) piece_hdr[127:96] = head_dw[0];
  end

  // input acceptance
  logic [2:0] beat_dw;
  logic [LEN_DW_W-1:0] push_count;
  logic split_input;
  logic capture;
  logic take;

  assign beat_dw = in_eop ? 3'((in_nbytes + 5'd3) >> 2) : 3'(BEAT_DW);
  assign push_count = (pay_left_q < LEN_DW_W'(beat_dw)) ? pay_left_q : LEN_DW_W'(beat_dw);
  assign split_input = state_q == S_PIECE && !input_done_q &&
      (pay_left_q == '0 || count_q <= RING_COUNT_W'(RING - BEAT_DW));

  // The header beat of a tlp to be split sends nothing on, so it is taken
  // even in a cycle in which the store takes no beat.
  assign capture = state_q == S_PASS && in_valid && in_sop && needs_split && rst_n && !reinit;

  always_comb begin
    unique case (state_q)
      S_PASS:  in_ready = out_ready || capture;
      default: in_ready = split_input;
    endcase
  end

  assign take = in_valid && in_ready;

  // output beat of a piece
  logic emit;
  logic emit_abort;
  logic emit_eop;
  logic [2:0] pop_count;
  logic [RING_COUNT_W-1:0] need_dw;
  logic finish;

  always_comb begin
    need_dw = '0;
    if (hdr_pending_q) need_dw = hdr4_q ? '0 : RING_COUNT_W'(1);
    else if (piece_left_q < PIECE_W'(BEAT_DW)) need_dw = RING_COUNT_W'(piece_left_q);
    else need_dw = RING_COUNT_W'(BEAT_DW);
  end

  // The last beat of the last piece waits for the verdict on the tlp. A tlp
  // that ends short closes the piece it is in, or a piece of its own.
  assign emit_eop = hdr_pending_q ? (!hdr4_q && piece_dw_q == PIECE_W'(1)) :
      piece_left_q <= PIECE_W'(BEAT_DW);
  assign emit_abort = state_q == S_PIECE && bad_q;
  assign emit = state_q == S_PIECE && !bad_q && count_q >= need_dw &&
      !(emit_eop && last_piece && !input_done_q);
  assign pop_count = (emit && out_ready) ? 3'(need_dw) : 3'd0;
  assign finish = out_ready && (emit_abort || (emit && emit_eop && last_piece));

  // state
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      state_q <= S_PASS;
    end else begin
      unique case (state_q)
        S_PASS:  if (capture) state_q <= S_PIECE;
        S_PIECE: if (finish) state_q <= S_PASS;
        default: state_q <= S_PASS;
      endcase
    end
  end

  // header capture and piece plan
  always_ff @(posedge clk) begin
    if (capture) begin
      hdr_q      <= in_data;
      meta_q     <= in_meta;
      hdr4_q     <= fmt[0];
      cpl_q      <= is_cpl;
      split_dw_q <= PIECE_W'(split_dw);
      len_q      <= len_dw;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_pending_q <= 1'b0;
      first_piece_q <= 1'b0;
      piece_dw_q    <= '0;
      piece_left_q  <= '0;
      rem_dw_q      <= '0;
      addr_dw_q     <= '0;
      la_dw_q       <= '0;
      bc_q          <= '0;
    end else if (capture) begin
      hdr_pending_q <= 1'b1;
      first_piece_q <= 1'b1;
      piece_dw_q    <= first_dw;
      rem_dw_q      <= len_dw - LEN_DW_W'(first_dw);
      addr_dw_q     <= start_addr_dw;
      la_dw_q       <= start_la[6:2];
      first_la_q    <= start_la[1:0];
      bc_q          <= start_bc;
    end else if (emit && out_ready) begin
      if (hdr_pending_q) begin
        hdr_pending_q <= 1'b0;
        piece_left_q  <= piece_dw_q - PIECE_W'(need_dw);
      end else begin
        piece_left_q <= piece_left_q - PIECE_W'(need_dw);
      end
      if (emit_eop && !last_piece) begin
        hdr_pending_q <= 1'b1;
        first_piece_q <= 1'b0;
        piece_dw_q <= next_dw;
        rem_dw_q <= rem_dw_q - LEN_DW_W'(next_dw);
        addr_dw_q <= addr_dw_q + ADDR_DW_W'(piece_dw_q);
        la_dw_q <= la_dw_q + LA_DW_W'(piece_dw_q);
        bc_q <= bc_q - BC_W'({piece_dw_q, 2'b00}) + (first_piece_q ? BC_W'(first_la_q) : '0);
      end
    end
  end

  // input bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      pay_left_q   <= '0;
      input_done_q <= 1'b0;
      good_q       <= 1'b0;
      bad_q        <= 1'b0;
    end else if (capture) begin
      pay_left_q   <= len_dw - (fmt[0] ? '0 : LEN_DW_W'(1));
      input_done_q <= in_eop;
      good_q       <= in_good;
      bad_q        <= in_eop;
    end else if (state_q == S_PIECE && take) begin
      pay_left_q <= pay_left_q - push_count;
      if (in_eop) begin
        input_done_q <= 1'b1;
        good_q       <= in_good;
        if (pay_left_q > push_count) bad_q <= 1'b1;
      end
    end
  end

  // ring
  logic [RING_COUNT_W-1:0] push_dw;
  logic [BEAT_DW-1:0][DW_W-1:0] push_src;

  always_comb begin
    push_dw  = '0;
    push_src = in_data;
    if (capture) begin
      push_dw = fmt[0] ? '0 : RING_COUNT_W'(1);
      push_src[0] = in_data[127:96];
    end else if (state_q == S_PIECE && take) begin
      push_dw = RING_COUNT_W'(push_count);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BEAT_DW; k++) begin
      if (RING_COUNT_W'(k) < push_dw) ring_q[write_ptr_q+RING_PTR_W'(k)] <= push_src[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit || finish) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      read_ptr_q  <= read_ptr_q + RING_PTR_W'(pop_count);
      write_ptr_q <= write_ptr_q + RING_PTR_W'(push_dw);
      count_q     <= count_q + push_dw - RING_COUNT_W'(pop_count);
    end
  end

  // output
  always_comb begin
    out_piece = state_q != S_PASS;
    out_more = !last_piece && !emit_abort;
    out_need_data = NEED_DATA_W'((piece_dw_q + PIECE_W'(3)) >> 2);
    out_ret_hdr = last_piece || emit_abort;
    out_ret_data = last_piece ? NEED_DATA_W'((len_q + LEN_DW_W'(3)) >> 2) : '0;

    if (state_q == S_PASS) begin
      out_valid  = in_valid && !(in_sop && needs_split);
      out_data   = in_data;
      out_sop    = in_sop;
      out_eop    = in_eop;
      out_nbytes = in_nbytes;
      out_good   = in_good;
      out_meta   = in_meta;
    end else begin
      out_valid = emit || emit_abort;
      out_data = hdr_pending_q ? piece_hdr : head_dw;
      out_sop = hdr_pending_q;
      out_eop = emit_abort || emit_eop;
      out_nbytes = (!hdr_pending_q && need_dw != RING_COUNT_W'(BEAT_DW)) ?
          NBYTES_W'({need_dw, 2'b00}) : NBYTES_W'(BEAT_BYTES);
      out_good = good_q && !emit_abort;
      out_meta = meta_q;
    end
  end

endmodule
