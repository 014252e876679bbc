module wk_voq_split_chk
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter bit ROOT_PORT = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     reinit,
    input logic                     offered,
    input logic                     port_blocked,
    input logic                     taken,
    input logic                     capture,
    input logic [       BEAT_W-1:0] capture_hdr,
    input logic                     piece_end,
    input logic                     more,
    input logic                     good,
    input logic                     ret_hdr,
    input logic [  NEED_DATA_W-1:0] ret_data,
    input logic [PIECE_INDEX_W-1:0] piece_count
);

  // credits the ingress took for the tlp being split, from its own header
  logic [LEN_W:0] len_dw;
  logic [NEED_DATA_W:0] consumed_q;
  logic [NEED_DATA_W:0] data_sum_q;
  logic [1:0] hdr_sum_q;
  logic [NEED_DATA_W:0] data_total;
  logic [1:0] hdr_total;

  assign len_dw = (capture_hdr[17:16] == '0 && capture_hdr[31:24] == '0) ? 11'd1024 :
      {1'b0, capture_hdr[17:16], capture_hdr[31:24]};
  assign data_total = data_sum_q + (NEED_DATA_W + 1)'(ret_data);
  assign hdr_total = hdr_sum_q + 2'(ret_hdr);

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      consumed_q <= '0;
      data_sum_q <= '0;
      hdr_sum_q  <= '0;
    end else if (capture) begin
      consumed_q <= (NEED_DATA_W + 1)'((len_dw + 11'd3) >> 2);
      data_sum_q <= '0;
      hdr_sum_q  <= '0;
    end else if (piece_end) begin
      data_sum_q <= data_total;
      hdr_sum_q  <= hdr_total;
    end
  end

  // A tlp that ends bad is dropped whole and the store returns nothing for it,
  // so only a good one is held to its credits.
  a_returns_equal_consumed :
  assert property (@(posedge clk) disable iff (!rst_n || reinit)
      piece_end && !more && good |-> hdr_total == 2'd1 && data_total == consumed_q)
  else
    $error(
        "pieces return PH %0d PD %0d for PH 1 PD %0d consumed", hdr_total, data_total, consumed_q
    );

  a_header_credit_last :
  assert property (@(posedge clk) disable iff (!rst_n || reinit) piece_end && more |-> !ret_hdr);

  a_pieces_bound :
  assert property (@(posedge clk) disable iff (!rst_n || reinit)
      piece_end |-> piece_count < PIECE_INDEX_W'(MAX_PIECES))
  else $error("more than %0d pieces", MAX_PIECES);

  // The ingress of a root port cannot be held, so the skid queue must take
  // every beat. While the port is blocked its link is closed and the only
  // beats are the table's answers, which wait for ready.
  if (ROOT_PORT) begin : g_skid
    a_skid_takes_every_beat :
    assert property (@(posedge clk) disable iff (!rst_n || reinit)
        offered && !port_blocked |-> taken)
    else $error("beat offered while the skid queue is full");
  end

endmodule
