module wk_tl_egress_mps
  import wk_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input wk_mps_e mps,

    // a blocked port sends nothing and drops what it holds at one beat a cycle
    input logic block,

    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic         [  BEAT_W-1:0] in_data,
    input  logic                        in_sop,
    input  logic                        in_eop,
    input  logic         [NBYTES_W-1:0] in_nbytes,
    input  logic                        in_nullify,
    input  wk_tlp_meta_t                in_meta,

    output logic                        out_valid,
    input  logic                        out_ready,
    output logic         [  BEAT_W-1:0] out_data,
    output logic                        out_sop,
    output logic                        out_eop,
    output logic         [NBYTES_W-1:0] out_nbytes,
    output logic                        out_nullify,
    output wk_tlp_meta_t                out_meta,

    // a tlp above the mps, dropped with its credits given back to the ledger
    output logic                          reject,
    output wk_class_e                     refund_cls,
    output logic      [DATA_CREDIT_W-1:0] refund_data,

    // tlps dropped because the port is blocked, from the input and from the output register
    output logic      [1:0] block_drop,
    output wk_class_e [1:0] block_cls
);

  localparam int LEN_DW_W = 11;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PASS,
    S_DROP,
    S_FLUSH,
    S_BLOCK
  } state_e;

  state_e state_q;

  // first beat decode
  // verilator lint_off UNUSEDSIGNAL
  // only the data bit of fmt is needed here
  logic [2:0] fmt;
  // verilator lint_on UNUSEDSIGNAL
  logic [4:0] tlp_kind;
  logic [LEN_DW_W-1:0] len_dw;
  logic oversize;
  wk_class_e cls;
  wk_class_e cls_q;

  assign fmt = tlp_fmt(in_data);
  assign tlp_kind = tlp_type(in_data);
  assign len_dw = (tlp_length(in_data) == '0) ? LEN_DW_W'(1024) : LEN_DW_W'(tlp_length(in_data));
  assign oversize = fmt[1] && len_dw > (LEN_DW_W'(32) << mps);

  always_comb begin
    if (tlp_kind == TYPE_CPL || tlp_kind == TYPE_CPL_LOCKED) cls = CLS_CPL;
    else if ((tlp_kind == TYPE_MEM && fmt[1]) || tlp_kind[4:3] == TYPE_MSG_HI) cls = CLS_P;
    else cls = CLS_NP;
  end

  // beats
  logic out_take;
  logic first;
  logic drop_first;
  logic pass_beat;

  logic block_beat;
  logic block_end;
  logic withdraw;

  // Every sop starts a tlp, because a forced containment step can leave the one
  // before without its last beat.
  assign out_take = !out_valid || out_ready;
  assign first = in_sop;
  assign drop_first = first && oversize && !block;
  assign pass_beat = in_valid && in_ready && !block && ((first && !oversize) || state_q == S_PASS);

  // A tlp that a block catches before its last beat is counted at that beat, unless
  // the reassembly ends it nullified, because then the reassembly counts it.
  assign block_beat = block && (first || state_q == S_PASS || state_q == S_BLOCK);
  assign block_end = in_valid && in_eop && !in_nullify &&
      (block_beat || (state_q == S_BLOCK && !first));
  assign withdraw = block && out_valid && !out_ready && out_eop && !out_nullify;

  always_comb begin
    if (block) in_ready = 1'b1;
    else if (in_sop) in_ready = drop_first || out_take;
    else if (state_q == S_PASS) in_ready = out_take;
    else in_ready = 1'b1;
  end

  // state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else if (in_valid && in_ready && first) begin
      if (in_eop) state_q <= S_IDLE;
      else if (block_beat) state_q <= S_BLOCK;
      else if (drop_first) state_q <= S_DROP;
      else state_q <= in_nullify ? S_FLUSH : S_PASS;
    end else if (in_valid && in_ready) begin
      unique case (state_q)
        S_IDLE:  state_q <= S_IDLE;
        S_PASS: begin
          if (in_eop) state_q <= S_IDLE;
          else if (block) state_q <= S_BLOCK;
          else if (in_nullify) state_q <= S_FLUSH;
        end
        default: if (in_eop) state_q <= S_IDLE;
      endcase
    end else if (block && state_q == S_PASS) begin
      state_q <= S_BLOCK;
    end
  end

  // rejection and refund, one cycle after the first beat
  always_ff @(posedge clk) begin
    if (!rst_n) reject <= 1'b0;
    else reject <= in_valid && drop_first;
    if (in_valid && drop_first) begin
      refund_cls  <= cls;
      refund_data <= DATA_CREDIT_W'((len_dw + LEN_DW_W'(3)) >> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && first) cls_q <= cls;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_drop <= '0;
    end else begin
      block_drop <= {withdraw, block_end && in_ready};
    end
    block_cls[0] <= first ? cls : cls_q;
    block_cls[1] <= out_meta.cls;
  end

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_sop     <= 1'b0;
      out_eop     <= 1'b0;
      out_nullify <= 1'b0;
    end else if (block) begin
      out_valid <= 1'b0;
    end else if (out_take) begin
      out_valid   <= pass_beat;
      out_sop     <= in_sop;
      out_eop     <= in_eop || in_nullify;
      out_nullify <= in_nullify;
    end
  end

  always_ff @(posedge clk) begin
    if (out_take && pass_beat) begin
      out_data   <= in_data;
      out_nbytes <= in_nbytes;
      if (in_sop) out_meta <= in_meta;
    end
  end

endmodule
