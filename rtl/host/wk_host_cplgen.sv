module wk_host_cplgen
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completions and the buffer beats each one carries
    input  logic         in_valid,
    output logic         in_ready,
    input  logic         in_has_desc,
    input  wk_dma_desc_t in_desc,
    input  wk_dma_job_t  in_job,

    // the last buffer read of a slot has been issued
    output logic                  read_done_valid,
    output logic [DMA_SLOT_W-1:0] read_done_slot,

    // buffer word writes from r, which take the port whenever they come
    input  logic                     wr_valid,
    input  logic [DMABUF_ADDR_W-1:0] wr_addr,
    input  logic [DMABUF_DATA_W-1:0] wr_data,
    output logic                     buf_ready,

    wk_scrub_if.ram scrub,

    // inputs closed now, and the cycle each closes
    input logic [NUM_PORTS-1:0] blocked,
    input logic [NUM_PORTS-1:0] epoch_event,

    // completions toward the host input
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic         [  BEAT_W-1:0] out_data,
    output logic                        out_sop,
    output logic                        out_eop,
    output logic         [NBYTES_W-1:0] out_nbytes,
    output wk_tlp_meta_t                out_meta,
    output logic                        out_closed,

    output logic              err_abort,
    output logic              err_unsupported,
    output logic [BEAT_W-1:0] err_hdr,
    output logic [PORT_W-1:0] err_port,
    output logic              err_sbe,
    output logic              err_dbe,

    // a completion built before its input closed is dropped here
    output logic stale_cpl
);

  localparam int JOB_DEPTH = 4;
  localparam int DESC_DEPTH = 4;
  // The beats of a whole completion must fit before its header goes. A
  // completion of 512 bytes that starts inside a beat takes 17 entries.
  localparam int ENTRY_HALF = 10;
  localparam int ENTRIES = 2 * ENTRY_HALF;
  localparam int ENTRY_COUNT_W = $clog2(ENTRIES + 1);
  localparam int HALF_COUNT_W = $clog2(ENTRY_HALF + 1);
  localparam int VERDICT_DEPTH = 24;
  localparam int READ_LATENCY = 2;

  // one buffer word as it is read, with one or two beats of a completion
  typedef struct packed {
    logic [BEAT_W-1:0] first;
    logic [BEAT_W-1:0] second;
    logic              two;
  } entry_t;

  typedef struct packed {
    logic half;
    logic two;
    logic last;
  } read_tag_t;

  // split of each completion into its header and its buffer reads
  logic                             job_in_ready;
  logic                             desc_in_ready;
  logic                             job_valid;
  logic                             job_pop;
  wk_dma_job_t                      job;
  logic                             desc_valid;
  logic                             desc_pop;
  // the stale bit of a waiting completion is kept as the fifo's mark
  /* verilator lint_off UNUSEDSIGNAL */
  wk_dma_desc_t                     desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             desc_closed;

  // buffer reads
  logic                             rd_active_q;
  logic                             rd_final_q;
  logic         [   DMA_SLOT_W-1:0] rd_slot_q;
  logic         [DMABUF_ADDR_W-1:0] rd_word_q;
  logic                             rd_half_q;
  logic         [              5:0] rd_left_q;
  logic                             rd_two;
  logic                             rd_last;
  logic                             rd_issue;
  logic         [ENTRY_COUNT_W-1:0] inflight_q;
  read_tag_t    [ READ_LATENCY-1:0] tag_q;
  logic                             dbe_seen_q;

  // the buffer
  logic                             ram_req;
  logic         [DMABUF_ADDR_W-1:0] ram_addr;
  logic                             ram_rvalid;
  logic         [DMABUF_DATA_W-1:0] ram_rdata;
  logic                             ram_sbe;
  logic                             ram_dbe;

  // staged beats and verdicts
  logic                             entry_push;
  entry_t                           entry_in;
  logic                             mid_valid;
  logic                             mid_ready;
  entry_t                           mid_entry;
  logic                             entry_valid;
  logic                             entry_pop;
  entry_t                           entry;
  logic         [ HALF_COUNT_W-1:0] tail_count;
  logic         [ HALF_COUNT_W-1:0] head_count;
  logic         [ENTRY_COUNT_W-1:0] entry_count;
  logic                             verdict_push;
  logic                             verdict_valid;
  logic                             verdict_pop;
  logic                             verdict_dbe;

  // completion tlps
  logic                             cpl_valid;
  logic                             cpl_ready;
  logic         [       BEAT_W-1:0] cpl_data;
  logic                             cpl_sop;
  logic                             cpl_eop;
  logic         [     NBYTES_W-1:0] cpl_nbytes;
  wk_tlp_meta_t                     cpl_meta;
  logic         [              5:0] out_beat_q;
  logic         [              5:0] out_beats;
  logic                             need_chunk;
  logic                             second_q;
  logic         [       BEAT_W-1:0] data_head;
  logic         [       BEAT_W-1:0] prev_q;
  logic                             beat_take;
  logic                             sink;
  logic                             drop_q;
  logic                             desc_stale;
  logic                             fmt_go;

  assign in_ready = job_in_ready && desc_in_ready;

  // the fill levels of these fifos are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(wk_dma_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && in_ready),
      .in_ready (job_in_ready),
      .in_data  (in_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  wk_host_mark_fifo #(
      .WIDTH($bits(wk_dma_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid && in_ready && in_has_desc),
      .in_ready   (desc_in_ready),
      .in_data    (in_desc),
      .in_port    (in_desc.port),
      .in_mark    (in_desc.stale),
      .out_valid  (desc_valid),
      .out_ready  (desc_pop),
      .out_data   (desc),
      .out_mark   (desc_closed),
      .epoch_event(epoch_event)
  );

  // A job without beats only marks its slot done. A job with beats loads the
  // reader, which marks the slot done with its last read.
  assign job_pop = job_valid && !rd_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
    end else if (job_pop) begin
      rd_active_q <= job.beats != '0;
    end else if (rd_issue && rd_last) begin
      rd_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      rd_final_q <= job.final_job;
      rd_slot_q  <= job.slot;
      rd_word_q  <= job.word;
      rd_half_q  <= job.half;
      rd_left_q  <= job.beats;
    end else if (rd_issue) begin
      rd_word_q <= rd_word_q + 1'b1;
      rd_half_q <= 1'b0;
      rd_left_q <= rd_left_q - (rd_two ? 6'd2 : 6'd1);
    end
  end

  assign read_done_valid = (job_pop && job.beats == '0 && job.final_job) ||
      (rd_issue && rd_last && rd_final_q);
  assign read_done_slot = job_pop ? job.slot : rd_slot_q;

  // Reads take the port only when r writes nothing, and only while every
  // word already read or in flight still fits the staging fifo. Reads also
  // wait while the scrubber waits, because r writes cannot be held back and
  // only the cycles they leave free are left for the scrub read and
  // write-back.
  assign rd_two = !rd_half_q && rd_left_q >= 6'd2;
  assign rd_last = rd_left_q == (rd_two ? 6'd2 : 6'd1);
  assign rd_issue = rd_active_q && !wr_valid && buf_ready && !scrub.req &&
      ENTRY_COUNT_W'(entry_count + inflight_q) < ENTRY_COUNT_W'(ENTRIES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
      dbe_seen_q <= 1'b0;
    end else begin
      inflight_q <= inflight_q + ENTRY_COUNT_W'(rd_issue) - ENTRY_COUNT_W'(entry_push);
      if (entry_push) dbe_seen_q <= !tag_q[READ_LATENCY-1].last && (dbe_seen_q || ram_dbe);
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= '{half: rd_half_q, two: rd_two, last: rd_last};
    for (int stage = 1; stage < READ_LATENCY; stage++) tag_q[stage] <= tag_q[stage-1];
  end

  assign ram_req  = wr_valid || rd_issue;
  assign ram_addr = wr_valid ? wr_addr : rd_word_q;

  wk_ecc_ram #(
      .WORDS (DMABUF_WORDS),
      .DATA_W(DMABUF_DATA_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .we        (wr_valid),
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
      .init_done (buf_ready)
  );

  assign scrub.init_done = buf_ready;
  assign scrub.rd_sbe = ram_sbe;
  assign scrub.rd_dbe = ram_dbe;
  assign err_sbe = ram_sbe;
  assign err_dbe = ram_dbe;

  // every read returns into the staging fifo, which always has room for it
  assign entry_push = ram_rvalid;

  assign entry_in.first = tag_q[READ_LATENCY-1].half ? ram_rdata[DMABUF_DATA_W-1:BEAT_W] :
      ram_rdata[BEAT_W-1:0];
  assign entry_in.second = ram_rdata[DMABUF_DATA_W-1:BEAT_W];
  assign entry_in.two = tag_q[READ_LATENCY-1].two;

  assign verdict_push = entry_push && tag_q[READ_LATENCY-1].last;

  // Two fifos in series keep each ring within the size kept in flops. The
  // reader's count keeps the tail from filling, so its ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(ENTRY_HALF)
  ) u_entry_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_push),
      .in_ready (),
      .in_data  (entry_in),
      .out_valid(mid_valid),
      .out_ready(mid_ready),
      .out_data (mid_entry),
      .count    (tail_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wk_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(ENTRY_HALF)
  ) u_entry_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mid_valid),
      .in_ready (mid_ready),
      .in_data  (mid_entry),
      .out_valid(entry_valid),
      .out_ready(entry_pop),
      .out_data (entry),
      .count    (head_count)
  );

  assign entry_count = ENTRY_COUNT_W'(tail_count) + ENTRY_COUNT_W'(head_count);

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH(1),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (verdict_push),
      .in_ready (),
      .in_data  (dbe_seen_q || ram_dbe),
      .out_valid(verdict_valid),
      .out_ready(verdict_pop),
      .out_data (verdict_dbe),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Completion tlps, with the data shifted behind the three header dwords. A
  // completion with data starts only once all its beats are staged, and one
  // whose beats read an uncorrectable word is sent poisoned.
  assign out_beats = (desc.dwords == '0) ? 6'd1 : 6'((9'(desc.dwords) + 9'd6) >> 2);
  assign need_chunk = desc.dwords != '0 && out_beat_q < desc.chunks;
  assign data_head = second_q ? entry.second : entry.first;

  assign cpl_sop = out_beat_q == '0;
  assign cpl_eop = out_beat_q == out_beats - 1'b1;
  assign cpl_valid  = desc_valid && (desc.chunks == '0 || verdict_valid) &&
      (!need_chunk || entry_valid);
  assign cpl_nbytes = end_bytes(2'd3 + desc.dwords[1:0]);
  assign cpl_meta = host_meta(desc.port, CLS_CPL, desc.ro, desc.ido, desc.split);

  always_comb begin
    logic [BEAT_W-1:0] header;
    header = cpl_hdr(
      desc.status,
      desc.byte_count,
      desc.requester_id,
      desc.tag,
      desc.lower_addr,
      desc.ro,
      desc.ido,
      LEN_W'(desc.dwords)
    );
    header[22] = desc.chunks != '0 && verdict_dbe;
    cpl_data =
        dw_window({need_chunk ? data_head : '0, cpl_sop ? '0 : prev_q}, 3'(desc.lane) + 3'd1);
    if (cpl_sop) cpl_data[95:0] = header[95:0];
    err_hdr = header;
  end

  // A completion whose input has closed since it was built goes nowhere, and
  // its staged beats are read out and dropped as if it had been sent.
  assign desc_stale = desc_closed || blocked[desc.port];
  assign sink = cpl_sop ? desc_stale : drop_q;
  assign fmt_go = cpl_valid && (sink || cpl_ready);
  assign stale_cpl = fmt_go && cpl_sop && sink;

  assign err_abort = fmt_go && !sink && cpl_sop && desc.status == CPL_CA;
  assign err_unsupported = fmt_go && !sink && cpl_sop && desc.status == CPL_UR;
  assign err_port = desc.port;

  assign beat_take = fmt_go && need_chunk;
  assign entry_pop = beat_take && (second_q || !entry.two);
  assign desc_pop = fmt_go && cpl_eop;
  assign verdict_pop = desc_pop && desc.chunks != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q <= '0;
      second_q   <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      if (fmt_go && cpl_sop) drop_q <= desc_stale;
      if (desc_pop) out_beat_q <= '0;
      else if (fmt_go) out_beat_q <= out_beat_q + 1'b1;
      if (beat_take) second_q <= !second_q && entry.two;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) prev_q <= data_head;
  end

  // A completion that waits here while its input closes is marked, and the
  // host input's multiplexer drops it if the input reopens before it leaves.
  wk_host_mark_fifo #(
      .WIDTH(BEAT_W + 2 + NBYTES_W + $bits(wk_tlp_meta_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cpl_valid && !sink),
      .in_ready   (cpl_ready),
      .in_data    ({cpl_data, cpl_sop, cpl_eop, cpl_nbytes, cpl_meta}),
      .in_port    (desc.port),
      .in_mark    (1'b0),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   ({out_data, out_sop, out_eop, out_nbytes, out_meta}),
      .out_mark   (out_closed),
      .epoch_event(epoch_event)
  );

endmodule
