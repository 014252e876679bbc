module wk_dll_replay
  import wk_pkg::*;
  import wk_dll_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // link state
    input  logic               link_reset,
    input  logic               dl_active,
    input  logic [LIMIT_W-1:0] replay_limit,
    output logic               init_done,

    // acks and naks from the receiver
    input logic             acknak_valid,
    input logic             acknak_nak,
    input logic [SEQ_W-1:0] acknak_seq,

    // new tlps from the framer
    output logic                      start_ok,
    output logic [   WORD_ADDR_W-1:0] start_word,
    output logic [         SEQ_W-1:0] next_transmit_seq,
    input  logic                      commit_valid,
    input  logic [PACKET_BYTES_W-1:0] commit_bytes,
    input  logic                      wr_valid,
    output logic                      wr_ready,
    input  logic [   WORD_ADDR_W-1:0] wr_addr,
    input  logic [        WORD_W-1:0] wr_data,
    input  logic                      wr_last,
    input  logic                      frame_busy,

    // replayed tlp packet beats toward the transmitter
    output logic                tlp_valid,
    output logic [  BEAT_W-1:0] tlp_data,
    output logic                tlp_sop,
    output logic                tlp_eop,
    output logic [NBYTES_W-1:0] tlp_nbytes,
    output logic                tlp_nullify,
    input  logic                tlp_take,
    input  logic                tlp_sent,

    // scrub slot of the replay buffer
    wk_scrub_if.ram scrub,

    // events
    output logic halted,
    output logic retrain,
    output logic err_dl_protocol,
    output logic err_replay_timeout,
    output logic err_replay_rollover,
    output logic err_corr_internal,
    output logic err_uncorr_internal,
    output logic discard_uncorr,
    output logic drop_valid,
    output logic [SEQ_W-1:0] drop_count,
    output logic nts_disagree,
    output logic ackd_disagree
);

  localparam int RING = REPLAY_WORDS;
  localparam int WORDS_W = $clog2(MAX_PACKET_WORDS + 1);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int READ_LATENCY = 2;
  localparam logic [SEQ_W-1:0] ACKD_RESET = SEQ_W'(SEQ_SPACE - 1);

  // words of a packet of the given bytes
  function automatic logic [WORDS_W-1:0] packet_words(input logic [PACKET_BYTES_W-1:0] bytes);
    return WORDS_W'((bytes + PACKET_BYTES_W'(WORD_BYTES - 1)) >> $clog2(WORD_BYTES));
  endfunction

  // sequence numbers
  logic [SEQ_W-1:0] ackd_seq;
  logic             nts_we;
  logic [SEQ_W-1:0] nts_next;
  logic             ackd_we;
  logic [SEQ_W-1:0] ackd_next;
  logic [SEQ_W-1:0] newest_seq;
  logic [SEQ_W-1:0] unacked;
  logic             nothing_unacked;

  assign newest_seq = next_transmit_seq - 1'b1;
  assign unacked = newest_seq - ackd_seq;
  assign nothing_unacked = unacked == '0;

  wk_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE('0)
  ) u_next_transmit_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (nts_we),
      .d       (nts_next),
      .q       (next_transmit_seq),
      .disagree(nts_disagree)
  );

  wk_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(ACKD_RESET)
  ) u_ackd_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (ackd_we),
      .d       (ackd_next),
      .q       (ackd_seq),
      .disagree(ackd_disagree)
  );

  // descriptor ring, start word and packet bytes per sequence number
  logic [   WORD_ADDR_W-1:0] ring_start      [RING];
  logic [PACKET_BYTES_W-1:0] ring_bytes      [RING];
  logic [   WORD_ADDR_W-1:0] alloc_ptr_q;
  logic [   WORD_ADDR_W-1:0] free_ptr_q;
  logic [         SEQ_W-1:0] written_seq_q;
  logic [   WORD_ADDR_W-1:0] used;
  logic [   WORD_ADDR_W-1:0] free_target;
  logic [         SEQ_W-1:0] oldest_seq;
  logic                      replay_active_q;

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      ring_start[next_transmit_seq[WORD_ADDR_W-1:0]] <= alloc_ptr_q;
      ring_bytes[next_transmit_seq[WORD_ADDR_W-1:0]] <= commit_bytes;
    end
  end

  assign oldest_seq = ackd_seq + 1'b1;
  assign free_target = nothing_unacked ? alloc_ptr_q : ring_start[oldest_seq[WORD_ADDR_W-1:0]];
  assign used = alloc_ptr_q - free_ptr_q;
  assign start_word = alloc_ptr_q;
  assign start_ok    = dl_active && init_done && !halted && !replay_active_q &&
      int'(used) <= RING - START_ROOM && int'(unacked) < MAX_UNACKED;

  assign nts_we = link_reset || commit_valid;
  assign nts_next = link_reset ? '0 : next_transmit_seq + 1'b1;

  // words are freed behind acks, except while a replay may still read them
  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      alloc_ptr_q   <= '0;
      free_ptr_q    <= '0;
      written_seq_q <= '0;
    end else begin
      if (commit_valid) alloc_ptr_q <= alloc_ptr_q + WORD_ADDR_W'(packet_words(commit_bytes));
      if (!replay_active_q) free_ptr_q <= free_target;
      if (wr_valid && wr_ready && wr_last) written_seq_q <= written_seq_q + 1'b1;
    end
  end

  // ack and nak
  logic               acknak_ok;
  logic               acknak_take;
  logic               frees;
  logic               nak_replay;
  logic               timer_expired;
  logic               replay_request;
  logic [        1:0] replay_num_q;
  logic [        1:0] replay_num;
  logic               timer_on_q;
  logic [LIMIT_W-1:0] timer_q;
  logic               restart_q;

  assign acknak_take = acknak_valid && !link_reset && !halted;
  assign acknak_ok = (newest_seq - acknak_seq) <= unacked;
  assign frees = acknak_take && acknak_ok && acknak_seq != ackd_seq;
  assign nak_replay = acknak_take && acknak_ok && acknak_nak && acknak_seq != newest_seq;
  assign timer_expired = timer_on_q && timer_q >= replay_limit && !halted && !nothing_unacked;
  assign replay_request = nak_replay || timer_expired;

  assign replay_num = frees ? '0 : replay_num_q;
  assign ackd_we = link_reset || frees;
  assign ackd_next = link_reset ? ACKD_RESET : acknak_seq;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      replay_num_q        <= '0;
      timer_on_q          <= 1'b0;
      timer_q             <= '0;
      retrain             <= 1'b0;
      err_dl_protocol     <= 1'b0;
      err_replay_timeout  <= 1'b0;
      err_replay_rollover <= 1'b0;
    end else begin
      retrain             <= 1'b0;
      err_dl_protocol     <= acknak_take && !acknak_ok;
      err_replay_timeout  <= timer_expired;
      err_replay_rollover <= 1'b0;

      if (timer_on_q) timer_q <= timer_q + 1'b1;
      if (tlp_sent && !timer_on_q && !nothing_unacked) begin
        timer_on_q <= 1'b1;
        timer_q    <= '0;
      end
      if (frees) begin
        replay_num_q <= '0;
        timer_q      <= '0;
        if (acknak_seq == newest_seq) timer_on_q <= 1'b0;
      end
      if (halted || nothing_unacked) timer_on_q <= 1'b0;

      if (replay_request) begin
        timer_q <= '0;
        if (replay_num == 2'd3) begin
          replay_num_q        <= '0;
          retrain             <= 1'b1;
          err_replay_rollover <= 1'b1;
        end else begin
          replay_num_q <= replay_num + 1'b1;
        end
      end
    end
  end

  // replay walk over the unacknowledged packets, oldest first
  logic [         SEQ_W-1:0] rd_seq_q;
  logic [   WORD_ADDR_W-1:0] rd_addr_q;
  logic [       WORDS_W-1:0] rd_left_q;
  logic                      rd_first_q;
  logic [PACKET_BYTES_W-1:0] rd_bytes_q;
  logic [         SEQ_W-1:0] pick_seq;
  logic                      pick_stays;
  logic                      boundary;
  logic                      issue;
  logic                      credit;
  logic                      walk_idle;
  logic                      flush;

  // packet in the fifo or in the read pipe
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic                      first;
    logic                      penult;
    logic                      last;
    logic [PACKET_BYTES_W-1:0] bytes;
  } read_info_t;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              dbe;
    read_info_t        info;
  } read_word_t;

  read_info_t [READ_LATENCY-1:0] pipe_info_q;
  logic       [READ_LATENCY-1:0] pipe_valid_q;
  logic       [FIFO_COUNT_W-1:0] fifo_count;
  logic                          fifo_in_valid;
  logic                          fifo_out_valid;
  logic                          fifo_out_ready;
  read_word_t                    fifo_in;
  read_word_t                    fifo_out;

  // verilator lint_off UNUSEDSIGNAL
  // the fifo never refuses, because reads are issued against its free entries
  logic                          fifo_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign flush = link_reset || halted;
  assign pick_stays = (rd_seq_q - oldest_seq) <= (next_transmit_seq - oldest_seq);
  assign pick_seq = (restart_q || !pick_stays) ? oldest_seq : rd_seq_q;
  assign boundary = rd_left_q == '0 && init_done && !flush;
  assign credit = int'(fifo_count) + int'(pipe_valid_q[0]) + int'(pipe_valid_q[1]) < FIFO_DEPTH;
  // Replay reads wait until the framer has written its last tlp, so no link
  // write takes a read slot and the output fifo cannot run dry inside a packet.
  assign issue = rd_left_q != '0 && credit && init_done && !flush && !frame_busy;
  assign walk_idle = rd_left_q == '0 && rd_seq_q == next_transmit_seq;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      rd_seq_q   <= '0;
      rd_left_q  <= '0;
      rd_first_q <= 1'b0;
    end else if (halted) begin
      rd_left_q <= '0;
    end else if (boundary && replay_active_q) begin
      rd_seq_q <= pick_seq;
      if (pick_seq != written_seq_q) begin
        rd_addr_q  <= ring_start[pick_seq[WORD_ADDR_W-1:0]];
        rd_bytes_q <= ring_bytes[pick_seq[WORD_ADDR_W-1:0]];
        rd_left_q  <= packet_words(ring_bytes[pick_seq[WORD_ADDR_W-1:0]]);
        rd_first_q <= 1'b1;
      end
    end else if (issue) begin
      rd_addr_q  <= rd_addr_q + 1'b1;
      rd_left_q  <= rd_left_q - 1'b1;
      rd_first_q <= 1'b0;
      if (rd_left_q == WORDS_W'(1)) rd_seq_q <= rd_seq_q + 1'b1;
    end
  end

  // replay state
  logic out_in_packet_q;
  logic replay_done;

  assign replay_done = replay_active_q && !restart_q && walk_idle && pipe_valid_q == '0 &&
      !fifo_out_valid && !out_in_packet_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      replay_active_q <= 1'b0;
      restart_q       <= 1'b0;
    end else begin
      if (boundary) restart_q <= 1'b0;
      if (replay_done) replay_active_q <= 1'b0;
      if (replay_request) begin
        replay_active_q <= 1'b1;
        restart_q       <= 1'b1;
      end
    end
  end

  // ram port, link writes ahead of replay reads
  logic                   ram_req;
  logic                   ram_we;
  logic [WORD_ADDR_W-1:0] ram_addr;
  logic [     WORD_W-1:0] ram_wdata;
  logic                   ram_rvalid;
  logic [     WORD_W-1:0] ram_rdata;
  logic                   ram_sbe;
  logic [WORD_ADDR_W-1:0] ram_read_addr;
  logic                   ram_dbe;

  // a link write is never refused, because its beat has already been sent
  assign wr_ready = init_done && !link_reset;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = rd_addr_q;
    ram_wdata = wr_data;
    if (wr_valid && wr_ready) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wr_addr;
    end else if (issue) begin
      ram_req = 1'b1;
    end
  end

  wk_ecc_ram #(
      .WORDS (REPLAY_WORDS),
      .DATA_W(WORD_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .we        (ram_we),
      .addr      (ram_addr),
      .wdata     (ram_wdata),
      .rvalid    (ram_rvalid),
      .rdata     (ram_rdata),
      .rd_sbe    (ram_sbe),
      .rd_dbe    (ram_dbe),
      .rd_addr   (ram_read_addr),
      .scrub_req (scrub.req),
      .scrub_ack (scrub.ack),
      .scrub_addr(scrub.addr[WORD_ADDR_W-1:0]),
      .scrub_sbe (scrub.sbe),
      .scrub_dbe (scrub.dbe),
      .init_done (init_done)
  );

  assign scrub.addr[scrub.ADDR_W-1:WORD_ADDR_W] = '0;
  assign scrub.init_done = init_done;
  assign scrub.rd_sbe = ram_sbe;
  assign scrub.rd_dbe = ram_dbe;
  assign scrub.rd_addr = scrub.ADDR_W'(ram_read_addr);

  // read pipe alongside the ram latency
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_info_q[0] <= '{
        seq: rd_seq_q,
        first: rd_first_q,
        penult: rd_left_q == WORDS_W'(2),
        last: rd_left_q == WORDS_W'(1),
        bytes: rd_bytes_q
    };
    pipe_info_q[1] <= pipe_info_q[0];
  end

  assign fifo_in_valid = pipe_valid_q[1] && ram_rvalid && !flush;
  assign fifo_in = '{data: ram_rdata, dbe: ram_dbe, info: pipe_info_q[1]};

  wk_fifo #(
      .WIDTH($bits(read_word_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // beats of the head word
  logic                upper_q;
  logic                bad_q;
  logic                single_beat;
  logic                seq_mismatch;
  logic                bad_beat;
  logic [NBYTES_W-1:0] last_nbytes;
  logic [         4:0] last_offset;
  logic [  BEAT_W-1:0] beat_data;

  // offset of the last byte, whose low bits place it in its word and beat
  assign last_offset    = fifo_out.info.bytes[4:0] - 1'b1;
  assign last_nbytes    = NBYTES_W'(last_offset[3:0]) + 1'b1;
  assign single_beat    = fifo_out.info.last && !last_offset[4];
  assign tlp_valid      = fifo_out_valid && !flush;
  assign beat_data      = upper_q ? fifo_out.data[WORD_W-1:BEAT_W] : fifo_out.data[BEAT_W-1:0];
  assign tlp_sop        = fifo_out.info.first && !upper_q;
  assign tlp_eop        = fifo_out.info.last && (upper_q || single_beat);
  assign tlp_nbytes     = tlp_eop ? last_nbytes : NBYTES_W'(BEAT_BYTES);
  assign seq_mismatch   = tlp_sop && {fifo_out.data[3:0], fifo_out.data[15:8]} != fifo_out.info.seq;
  assign bad_beat       = fifo_out.dbe || seq_mismatch;
  assign tlp_nullify    = tlp_eop && (bad_q || bad_beat);
  assign fifo_out_ready = tlp_valid && tlp_take && (upper_q || single_beat);

  // packet bytes from the start of this beat, exact near the lcrc
  localparam int REST_W = 7;

  logic [REST_W-1:0] word_rest;
  logic [REST_W-1:0] beat_rest;
  logic              bad_now;

  assign word_rest = fifo_out.info.last ? REST_W'(last_offset) + REST_W'(1) :
      fifo_out.info.penult ? REST_W'(last_offset) + REST_W'(WORD_BYTES + 1) : '1;
  assign beat_rest = upper_q ? word_rest - REST_W'(BEAT_BYTES) : word_rest;
  assign bad_now = bad_q || bad_beat;

  // An uncorrected word can carry ones past the last byte, which the link
  // boundary wants zero, so the closing beat is masked. A packet found bad
  // has the lcrc bytes still to be sent complemented. When the closing beat
  // holds only two bytes and only the last word is bad, the first two lcrc
  // bytes have already left, so only the other two are complemented.
  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (tlp_eop && k >= int'(tlp_nbytes)) tlp_data[8*k+:8] = 8'h00;
      else if (bad_now && k + 4 >= int'(beat_rest) && k < int'(beat_rest))
        tlp_data[8*k+:8] = ~beat_data[8*k+:8];
      else tlp_data[8*k+:8] = beat_data[8*k+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      upper_q         <= 1'b0;
      bad_q           <= 1'b0;
      out_in_packet_q <= 1'b0;
    end else if (tlp_valid && tlp_take) begin
      upper_q         <= !fifo_out_ready;
      bad_q           <= !tlp_eop && (bad_q || bad_beat);
      out_in_packet_q <= !tlp_eop;
    end
  end

  // a packet that cannot be replayed stops the transmitter until the link goes down
  logic bad_sent;
  logic bad_held;
  logic bad_acked;
  logic bad_counted_q;

  assign bad_sent = tlp_valid && tlp_take && tlp_nullify;
  assign bad_held  = !nothing_unacked &&
      (fifo_out.info.seq - oldest_seq) <= (newest_seq - oldest_seq);
  assign bad_acked = frees && (fifo_out.info.seq - oldest_seq) <= (acknak_seq - oldest_seq);

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      halted              <= 1'b0;
      bad_counted_q       <= 1'b0;
      err_uncorr_internal <= 1'b0;
      err_corr_internal   <= 1'b0;
    end else begin
      if (bad_sent) halted <= 1'b1;
      if (bad_sent && bad_held && !bad_acked) bad_counted_q <= 1'b1;
      err_uncorr_internal <= bad_sent;
      err_corr_internal   <= ram_rvalid && ram_sbe && pipe_valid_q[1];
    end
  end

  // The nullified tlp is counted as uncorrectable when it leaves, and only if
  // no ack had freed it, so the drop at link down leaves it out. The drop is
  // reported as one count, taken from the sequence numbers before they reset.
  logic             link_reset_q;
  logic [SEQ_W-1:0] dropped;

  assign dropped = unacked - SEQ_W'(bad_counted_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_reset_q   <= 1'b0;
      drop_valid     <= 1'b0;
      discard_uncorr <= 1'b0;
    end else begin
      link_reset_q   <= link_reset;
      drop_valid     <= link_reset && !link_reset_q && dropped != '0;
      discard_uncorr <= bad_sent && bad_held && !bad_acked;
    end
  end

  always_ff @(posedge clk) drop_count <= dropped;

endmodule
