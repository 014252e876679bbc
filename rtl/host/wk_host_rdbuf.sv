module wk_host_rdbuf
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completion data of buffered slots
    input  logic                    wr_valid,
    output logic                    wr_ready,
    input  logic [RDBUF_ADDR_W-1:0] wr_addr,
    input  logic [RDBUF_DATA_W-1:0] wr_data,

    // slots to play back
    input  logic                       play_valid,
    output logic                       play_ready,
    input  logic          [SLOT_W-1:0] play_slot,
    output logic          [SLOT_W-1:0] slot,
    input  wk_host_slot_t              info,

    // read data of streaming slots
    input  logic                    st_valid,
    output logic                    st_ready,
    input  logic [  AXI_DATA_W-1:0] st_data,
    input  logic [AXI_SUB_ID_W-1:0] st_id,
    input  logic                    st_rlast,
    input  logic [      SLOT_W-1:0] st_slot,
    input  logic                    st_slot_last,

    // beats taken into the r channel
    output logic              beat_valid,
    output logic [SLOT_W-1:0] beat_slot,
    output logic              beat_last,

    // axi4 subordinate read data channel
    output logic [AXI_SUB_ID_W-1:0] s_axi_rid,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    wk_scrub_if.ram scrub,

    output logic ready,
    output logic err_sbe,
    output logic err_dbe
);

  localparam int WORD_DEPTH = 4;
  localparam int DESC_DEPTH = 4;
  localparam int WORD_COUNT_W = $clog2(WORD_DEPTH + 1);

  typedef struct packed {
    logic                    synth;
    logic                    new_word;
    logic                    half;
    logic [AXI_STRB_W-1:0]   lanes;
    logic [1:0]              resp;
    logic [AXI_SUB_ID_W-1:0] id;
    logic                    rlast;
    logic [SLOT_W-1:0]       slot;
    logic                    slot_last;
  } beat_desc_t;

  typedef struct packed {
    logic [AXI_SUB_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0]   data;
    logic [1:0]              resp;
    logic                    last;
  } rbeat_t;

  // ram port
  logic                    init_done;
  logic                    gap_q;
  logic                    blocked;
  logic                    ram_req;
  logic                    ram_we;
  logic [RDBUF_ADDR_W-1:0] ram_addr;
  logic                    ram_rvalid;
  logic [RDBUF_DATA_W-1:0] ram_rdata;
  logic                    ram_sbe;
  logic                    ram_dbe;
  logic                    rd_go;

  // playback issue
  typedef enum logic [1:0] {
    PB_IDLE,
    PB_START,
    PB_ISSUE
  } pb_state_e;

  pb_state_e                        pb_state_q;
  logic          [      SLOT_W-1:0] pb_slot_q;
  // fields of the slot record that playback ignores are trimmed by synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  wk_host_slot_t                    pb_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     BEATS_W-1:0] pb_beat_q;
  logic                             pb_first_q;
  logic          [RDBUF_ADDR_W-1:0] pb_word_q;
  logic          [     BEATS_W-1:0] pb_rel;
  logic          [            11:0] pb_addr_q;
  logic          [            11:0] pb_next_addr;
  logic          [  AXI_STRB_W-1:0] pb_lanes;
  logic          [             7:0] narrow_rel;
  logic          [RDBUF_ADDR_W-1:0] pb_word;
  logic                             pb_new_word;
  logic                             pb_need_read;
  logic                             pb_go;
  logic                             pb_last;
  beat_desc_t                       pb_desc;
  logic          [WORD_COUNT_W-1:0] words_out_q;

  logic                             desc_in_ready;
  logic                             desc_valid;
  logic                             desc_pop;
  beat_desc_t                       desc;
  logic                             word_valid;
  logic                             word_pop;
  logic          [  RDBUF_DATA_W:0] word_head;
  logic          [  RDBUF_DATA_W:0] word_q;

  // r channel
  logic                             pb_valid;
  rbeat_t                           pb_beat;
  logic          [  AXI_DATA_W-1:0] pb_data;
  logic                             pb_dbe;
  logic                             r_in_ready;
  logic                             take_stream;
  logic                             take_play;
  logic                             prefer_play_q;
  rbeat_t                           r_in;
  rbeat_t                           r_out;
  logic                             r_valid;

  // Functional accesses leave every other cycle free while the scrubber
  // waits, so that its read and write-back find the port idle.
  assign blocked = scrub.req && gap_q;

  assign ready   = rst_n && init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) gap_q <= 1'b0;
    else gap_q <= scrub.req && !gap_q;
  end

  assign wr_ready = rst_n && init_done && !blocked;
  assign rd_go    = pb_need_read && pb_go;
  assign ram_req  = (wr_valid && wr_ready) || rd_go;
  assign ram_we   = wr_valid && wr_ready;
  assign ram_addr = (wr_valid && wr_ready) ? wr_addr : pb_word;

  wk_ecc_ram #(
      .WORDS (RDBUF_WORDS),
      .DATA_W(RDBUF_DATA_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .we        (ram_we),
      .addr      (ram_addr),
      .wdata     (wr_data),
      .rvalid    (ram_rvalid),
      .rdata     (ram_rdata),
      .rd_sbe    (ram_sbe),
      .rd_dbe    (ram_dbe),
      .rd_addr   (scrub.rd_addr),
      .scrub_req (scrub.req),
      .scrub_ack (scrub.ack),
      .scrub_addr(scrub.addr),
      .scrub_sbe (scrub.sbe),
      .scrub_dbe (scrub.dbe),
      .init_done (init_done)
  );

  assign scrub.init_done = init_done;
  assign scrub.rd_sbe    = ram_sbe;
  assign scrub.rd_dbe    = ram_dbe;
  assign err_sbe         = ram_sbe;
  assign err_dbe         = ram_dbe;

  // playback of one slot at a time, beats in burst order
  assign play_ready      = rst_n && pb_state_q == PB_IDLE;
  assign slot            = pb_slot_q;

  // A narrow read walks its beat addresses, and each beat shows only its own
  // lanes of the block it falls in.
  always_comb begin
    logic [11:0] size_bytes;
    logic [11:0] aligned;
    logic [11:0] wrap_bytes;
    logic [ 4:0] lane_end;

    size_bytes   = 12'd1 << pb_info_q.size;
    aligned      = pb_addr_q & ~(size_bytes - 12'd1);
    wrap_bytes   = 12'(pb_info_q.nbeats) << pb_info_q.size;
    pb_next_addr = aligned + size_bytes;
    if (pb_info_q.wrap && (pb_next_addr & (wrap_bytes - 12'd1)) == '0) begin
      pb_next_addr = pb_next_addr - wrap_bytes;
    end
    lane_end = 5'(aligned[3:0]) + 5'(size_bytes);
    for (int k = 0; k < AXI_STRB_W; k++) begin
      pb_lanes[k] = !pb_info_q.narrow || (4'(k) >= pb_addr_q[3:0] && 5'(k) < lane_end);
    end
    narrow_rel = pb_addr_q[11:4] - pb_info_q.addr[11:4] + 8'(pb_info_q.half0) +
        8'(pb_info_q.wrap_start);
  end

  always_comb begin
    pb_rel = BEATS_W'(pb_info_q.half0) + pb_beat_q;
    if (pb_info_q.narrow) begin
      pb_rel = BEATS_W'(narrow_rel);
    end else if (pb_info_q.wrap) begin
      pb_rel = (BEATS_W'(pb_info_q.wrap_start) + pb_beat_q) & (pb_info_q.nbeats - 1'b1);
    end
  end

  assign pb_word = pb_info_q.base + RDBUF_ADDR_W'(pb_rel >> 1);
  assign pb_new_word = pb_first_q || pb_word != pb_word_q;
  assign pb_need_read = !pb_info_q.error && pb_new_word;
  assign pb_last = pb_beat_q == pb_info_q.nbeats - 1'b1;
  assign pb_go        = pb_state_q == PB_ISSUE && desc_in_ready && init_done &&
      (!pb_need_read || (!wr_valid && !blocked && words_out_q < WORD_COUNT_W'(WORD_DEPTH)));

  always_comb begin
    pb_desc           = '0;
    pb_desc.synth     = pb_info_q.error;
    pb_desc.new_word  = pb_need_read;
    pb_desc.half      = pb_rel[0];
    pb_desc.lanes     = pb_lanes;
    pb_desc.resp      = pb_info_q.error ? pb_info_q.resp : RESP_OKAY;
    pb_desc.id        = pb_info_q.id;
    pb_desc.rlast     = pb_last && pb_info_q.rlast_en;
    pb_desc.slot      = pb_slot_q;
    pb_desc.slot_last = pb_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pb_state_q <= PB_IDLE;
    end else begin
      unique case (pb_state_q)
        PB_IDLE:  if (play_valid) pb_state_q <= PB_START;
        PB_START: pb_state_q <= PB_ISSUE;
        PB_ISSUE: if (pb_go && pb_last) pb_state_q <= PB_IDLE;
        default:  pb_state_q <= PB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (play_valid && play_ready) pb_slot_q <= play_slot;
    if (pb_state_q == PB_START) begin
      pb_info_q  <= info;
      pb_beat_q  <= info.sent;
      pb_addr_q  <= info.addr;
      pb_first_q <= 1'b1;
    end
    if (pb_go) begin
      pb_beat_q  <= pb_beat_q + 1'b1;
      pb_addr_q  <= pb_next_addr;
      pb_first_q <= 1'b0;
      if (pb_need_read) pb_word_q <= pb_word;
    end
  end

  // words read and not yet used
  always_ff @(posedge clk) begin
    if (!rst_n) words_out_q <= '0;
    else words_out_q <= words_out_q + WORD_COUNT_W'(rd_go) - WORD_COUNT_W'(word_pop);
  end

  // read latency is covered by the word credit
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(beat_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pb_go),
      .in_ready (desc_in_ready),
      .in_data  (pb_desc),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc),
      .count    ()
  );

  wk_fifo #(
      .WIDTH(RDBUF_DATA_W + 1),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ram_rvalid),
      .in_ready (),
      .in_data  ({ram_dbe, ram_rdata}),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // beats of played slots
  always_comb begin
    logic [RDBUF_DATA_W:0] word;
    word = desc.new_word ? word_head : word_q;
    pb_dbe = !desc.synth && word[RDBUF_DATA_W];
    pb_data = desc.half ? word[RDBUF_DATA_W-1:AXI_DATA_W] : word[AXI_DATA_W-1:0];
    for (int k = 0; k < AXI_STRB_W; k++) begin
      if (!desc.lanes[k]) pb_data[8*k+:8] = 8'h00;
    end
    pb_valid = desc_valid && (!desc.new_word || word_valid);
    pb_beat = '{
        id: desc.id,
        data: (desc.synth || pb_dbe) ? '1 : pb_data,
        resp: pb_dbe ? RESP_SLVERR : desc.resp,
        last: desc.rlast
    };
  end

  assign desc_pop = take_play;
  assign word_pop = take_play && desc.new_word;

  always_ff @(posedge clk) begin
    if (word_pop) word_q <= word_head;
  end

  // r channel, one beat per cycle, alternating between sources when both wait
  // st_ready does not look at st_valid, so that no path runs from the
  // completion path through this arbiter and back
  assign st_ready    = r_in_ready && (!pb_valid || !prefer_play_q);
  assign take_stream = st_valid && st_ready;
  assign take_play   = r_in_ready && pb_valid && (!st_valid || prefer_play_q);

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_play_q <= 1'b0;
    else if (take_stream) prefer_play_q <= 1'b1;
    else if (take_play) prefer_play_q <= 1'b0;
  end

  assign r_in = take_play ? pb_beat : '{
          id: st_id,
          data: st_data,
          resp: RESP_OKAY,
          last: st_rlast
      };

  assign beat_valid = take_stream || take_play;
  assign beat_slot = take_play ? desc.slot : st_slot;
  assign beat_last = take_play ? desc.slot_last : st_slot_last;

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(2)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (r_in_ready),
      .in_data  (r_in),
      .out_valid(r_valid),
      .out_ready(s_axi_rready),
      .out_data (r_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_rvalid = rst_n && r_valid;
  assign s_axi_rid = r_out.id;
  assign s_axi_rdata = r_out.data;
  assign s_axi_rresp = r_out.resp;
  assign s_axi_rlast = r_out.last;

endmodule
