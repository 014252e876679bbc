module wk_dll_frame
  import wk_pkg::*;
  import wk_dll_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    // whole tlps from the egress
    wk_tlp_if.dst tlp_in,

    // sequence number and replay buffer room
    input  logic                      start_ok,
    input  logic [   WORD_ADDR_W-1:0] start_word,
    input  logic [         SEQ_W-1:0] next_transmit_seq,
    output logic                      commit_valid,
    output logic [PACKET_BYTES_W-1:0] commit_bytes,

    // packet beats toward the transmitter
    output logic                new_valid,
    output logic [  BEAT_W-1:0] new_data,
    output logic                new_sop,
    output logic                new_eop,
    output logic [NBYTES_W-1:0] new_nbytes,
    output logic                new_nullify,
    input  logic                new_take,
    input  logic                new_underrun,

    // replay buffer writes
    output logic                   wr_valid,
    input  logic                   wr_ready,
    output logic [WORD_ADDR_W-1:0] wr_addr,
    output logic [     WORD_W-1:0] wr_data,
    output logic                   wr_last,

    output logic busy
);

  localparam int SHIFT_BYTES = 2;
  localparam int SHIFT_W = 8 * SHIFT_BYTES;
  localparam int LCRC_BYTES = 4;
  localparam int INDEX_W = 6;

  // packet beat in front of the lcrc
  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic [NBYTES_W-1:0]    nbytes;
    logic                   first;
    logic                   last;
    logic                   nullified;
    logic [WORD_ADDR_W-1:0] addr;
    logic                   upper;
  } packet_beat_t;

  // stage 1, tlp beats shifted behind the sequence bytes
  logic                              in_tlp_q;
  logic                              carry_pending_q;
  logic                              carry_nullified_q;
  logic         [       SHIFT_W-1:0] carry_q;
  logic         [      NBYTES_W-1:0] carry_nbytes_q;
  logic         [       INDEX_W-1:0] index_q;
  logic         [   WORD_ADDR_W-1:0] start_q;
  logic         [PACKET_BYTES_W-1:0] bytes_q;
  logic         [       SHIFT_W-1:0] seq_bytes;
  logic         [       SHIFT_W-1:0] carry_in;
  logic                              take;
  logic                              load;
  logic                              f2_ready;
  packet_beat_t                      beat;
  logic                              beat_first;
  logic         [       INDEX_W-1:0] index;
  logic         [   WORD_ADDR_W-1:0] start;
  logic         [PACKET_BYTES_W-1:0] tlp_bytes;
  logic                              carry_next;

  assign seq_bytes = {next_transmit_seq[7:0], 4'b0000, next_transmit_seq[11:8]};
  assign carry_in = tlp_in.sop ? seq_bytes : carry_q;
  assign index = tlp_in.sop ? '0 : index_q;
  assign start = tlp_in.sop ? start_word : start_q;

  // stray beats outside a tlp, left over from a link reset, are taken and dropped
  assign tlp_in.ready = rst_n && !link_reset && f2_ready && !carry_pending_q &&
      (in_tlp_q || start_ok || !tlp_in.sop);
  assign take = tlp_in.valid && tlp_in.ready && (in_tlp_q || tlp_in.sop);
  assign carry_next = take && tlp_in.eop && int'(tlp_in.nbytes) + SHIFT_BYTES > BEAT_BYTES;
  assign load = take || (carry_pending_q && f2_ready);
  assign beat_first = !carry_pending_q && tlp_in.sop;

  assign tlp_bytes = (tlp_in.sop ? '0 : bytes_q) +
      PACKET_BYTES_W'(tlp_in.eop ? tlp_in.nbytes : NBYTES_W'(BEAT_BYTES));

  always_comb begin
    beat = '0;
    if (carry_pending_q) begin
      beat.data = BEAT_W'(carry_q);
      beat.nbytes = carry_nbytes_q;
      beat.last = 1'b1;
      beat.nullified = carry_nullified_q;
      beat.addr = start_q + WORD_ADDR_W'(index_q >> 1);
      beat.upper = index_q[0];
    end else begin
      beat.data   = {tlp_in.data[BEAT_W-SHIFT_W-1:0], carry_in};
      beat.nbytes = NBYTES_W'(BEAT_BYTES);
      beat.first  = tlp_in.sop;
      beat.addr   = start + WORD_ADDR_W'(index >> 1);
      beat.upper  = index[0];
      if (tlp_in.eop && !carry_next) begin
        beat.nbytes = NBYTES_W'(int'(tlp_in.nbytes) + SHIFT_BYTES);
        beat.last = 1'b1;
        beat.nullified = tlp_in.nullify;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      in_tlp_q        <= 1'b0;
      carry_pending_q <= 1'b0;
    end else begin
      if (take) in_tlp_q <= !tlp_in.eop;
      if (carry_next) carry_pending_q <= 1'b1;
      else if (load) carry_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      carry_q           <= tlp_in.data[BEAT_W-1-:SHIFT_W];
      carry_nbytes_q    <= NBYTES_W'(int'(tlp_in.nbytes) + SHIFT_BYTES - BEAT_BYTES);
      carry_nullified_q <= tlp_in.nullify;
      index_q           <= index + 1'b1;
      start_q           <= start;
      bytes_q           <= tlp_bytes;
    end
  end

  // the sequence number is used up when the egress ends the tlp without nullify
  assign commit_valid = take && tlp_in.eop && !tlp_in.nullify;
  assign commit_bytes = tlp_bytes + PACKET_BYTES_W'(SHIFT_BYTES + LCRC_BYTES);

  // lcrc over every packet beat as it enters stage 2
  logic [31:0] crc;

  // verilator lint_off UNUSEDSIGNAL
  // stage 2 holds the beat while the crc settles, so crc_valid adds nothing
  logic        crc_valid;
  // verilator lint_on UNUSEDSIGNAL

  wk_lcrc_beat u_lcrc (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (beat_first),
      .valid    (load),
      .data     (beat.data),
      .nbytes   (beat.nbytes),
      .crc      (crc),
      .crc_valid(crc_valid)
  );

  // stage 2, the lcrc is placed behind the last data byte
  packet_beat_t                    f2_q;
  logic                            f2_valid_q;
  logic                            spill_q;
  logic                            drop_q;
  logic         [            31:0] crc_q;
  logic         [            31:0] lcrc;
  logic         [LCRC_BYTES*8-1:0] spill_data;
  logic         [      BEAT_W-1:0] byte_mask;
  logic         [      BEAT_W-1:0] out_data;
  logic         [    NBYTES_W-1:0] out_nbytes;
  logic                            out_last;
  logic                            out_spills;
  logic                            word_ok;
  logic                            advance;

  // A withdrawn tlp already has beats on the link, so it leaves with the
  // complement of its lcrc as well as the nullify flag.
  assign lcrc = f2_q.nullified ? ~crc : crc;

  always_comb begin
    byte_mask = '0;
    for (int b = 0; b < BEAT_BYTES; b++) byte_mask[8*b+:8] = {8{b < int'(f2_q.nbytes)}};
  end

  assign spill_data = crc_q >> (8 * (BEAT_BYTES - int'(f2_q.nbytes)));

  always_comb begin
    out_data   = f2_q.data & byte_mask;
    out_nbytes = NBYTES_W'(BEAT_BYTES);
    out_last   = 1'b0;
    out_spills = 1'b0;
    if (spill_q) begin
      out_data   = BEAT_W'(spill_data);
      out_nbytes = NBYTES_W'(int'(f2_q.nbytes) + LCRC_BYTES - BEAT_BYTES);
      out_last   = 1'b1;
    end else if (f2_q.last) begin
      out_data = out_data | (BEAT_W'(lcrc) << (8 * int'(f2_q.nbytes)));
      if (int'(f2_q.nbytes) + LCRC_BYTES <= BEAT_BYTES) begin
        out_nbytes = NBYTES_W'(int'(f2_q.nbytes) + LCRC_BYTES);
        out_last   = 1'b1;
      end else begin
        out_spills = 1'b1;
      end
    end
  end

  // each beat goes to the link and into the word register in the same cycle
  assign new_valid   = f2_valid_q && !drop_q && word_ok;
  assign new_data    = out_data;
  assign new_sop     = f2_q.first && !spill_q;
  assign new_eop     = out_last;
  assign new_nbytes  = out_nbytes;
  assign new_nullify = out_last && f2_q.nullified;

  // After an underrun the rest of the packet is only written to the buffer,
  // and the replay that the partner's Nak or the replay timer starts sends it.
  assign advance     = f2_valid_q && word_ok && (drop_q || new_take);
  assign f2_ready    = !f2_valid_q || (advance && !out_spills);

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      f2_valid_q <= 1'b0;
      spill_q    <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      if (advance) begin
        spill_q    <= out_spills;
        f2_valid_q <= out_spills;
      end
      if (load) f2_valid_q <= 1'b1;
      if (new_underrun) drop_q <= 1'b1;
      else if (advance && out_last) drop_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      f2_q <= beat;
    end else if (advance && out_spills) begin
      f2_q.addr  <= f2_q.upper ? f2_q.addr + 1'b1 : f2_q.addr;
      f2_q.upper <= !f2_q.upper;
      crc_q      <= lcrc;
    end
  end

  // words of two beats
  logic              half_valid_q;
  logic [BEAT_W-1:0] half_q;
  logic              makes_word;
  logic              wr_free;

  assign makes_word = f2_q.upper || out_last;
  assign wr_free    = !wr_valid || wr_ready;
  assign word_ok    = !makes_word || wr_free;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      half_valid_q <= 1'b0;
      wr_valid     <= 1'b0;
    end else begin
      if (wr_ready) wr_valid <= 1'b0;
      if (advance) begin
        half_valid_q <= !makes_word;
        if (makes_word) wr_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (!makes_word) half_q <= out_data;
      if (makes_word) begin
        wr_addr <= f2_q.addr;
        wr_data <= f2_q.upper ? {out_data, half_q} : {{BEAT_W{1'b0}}, out_data};
        wr_last <= out_last && !f2_q.nullified;
      end
    end
  end

  assign busy = in_tlp_q || carry_pending_q || f2_valid_q || half_valid_q || wr_valid;

endmodule
