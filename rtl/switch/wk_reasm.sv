module wk_reasm
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int OUTPUT = 0
) (
    input logic clk,
    input logic rst_n,

          wk_cell_if.dst                             cell_in,
          wk_xbar_cfg_if.pool                        xcfg,
          wk_credit_if.pool                          credit,
          wk_tlp_if.src                              tlp_out,
    input logic                    [NUM_CLASSES-1:0] host_ready,
          wk_reasm_ledger_if.reasm                   ledger,
          wk_contain_if.unit                         contain,
          wk_discard_if.src                          discard,
          wk_scrub_if.ram                            scrub     [2],
          wk_err_if.src                              err
);

  localparam int QUEUES = (OUTPUT == HOST_PORT) ? NUM_CLASSES : 1;
  localparam int QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int CELLS_W = POOL_CELL_W + 1;

  // phase 0 here is the cycle in which beat 0 of a granted cell leaves the crossbar
  localparam int ARRIVE_DELAY = XBAR_SEL_DELAY + 1;

  // a granted cell is finished with by phase 3 of the timeslot after its arrival
  localparam int SETTLE = ARRIVE_DELAY + 2 * CELL_BEATS;

  localparam int HELD_W = POOL_CELL_W + 3;
  localparam int BACKLOG_W = HELD_W + 2;
  localparam int FIFO_BAD_W = 4;

  // timeslot phase, realigned by every grant toward this output
  logic [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= PHASE_W'(CELL_BEATS - XBAR_SEL_DELAY - 1);
    else if (xcfg.sel_valid[OUTPUT]) phase_q <= PHASE_W'(CELL_BEATS - XBAR_SEL_DELAY);
    else phase_q <= phase_q + 1'b1;
  end

  // grants still on their way in
  logic [SETTLE-1:0]             settle_valid_q;
  logic [SETTLE-1:0][PORT_W-1:0] settle_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_valid_q <= '0;
      settle_src_q   <= '0;
    end else begin
      settle_valid_q <= {settle_valid_q[SETTLE-2:0], xcfg.sel_valid[OUTPUT]};
      settle_src_q   <= {settle_src_q[SETTLE-2:0], xcfg.sel_src[OUTPUT]};
    end
  end

  // crossbar output, registered
  logic                   cell_start;
  logic                   beat_cell_q;
  logic                   beat_valid_q;
  logic    [  BEAT_W-1:0] beat_data_q;
  logic                   beat_sop_q;
  logic                   beat_eop_q;
  logic    [NBYTES_W-1:0] beat_nbytes_q;
  wk_mps_e                beat_split_q;
  logic                   beat_uerr_q;
  logic                   beat_kill_q;
  logic    [  PORT_W-1:0] beat_src_q;
  logic                   second_start;
  logic                   second_cell_q;
  logic                   second_valid_q;
  logic    [  BEAT_W-1:0] second_data_q;
  logic                   second_sop_q;
  logic                   second_eop_q;
  logic    [NBYTES_W-1:0] second_nbytes_q;
  wk_mps_e                second_split_q;
  logic                   second_uerr_q;

  assign cell_start   = cell_in.cell_valid[0];
  assign second_start = cell_in.cell_valid[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_cell_q  <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      beat_cell_q  <= cell_in.cell_valid[0];
      beat_valid_q <= cell_in.cell_valid[0] && cell_in.valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_cell_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      second_cell_q  <= cell_in.cell_valid[1];
      second_valid_q <= cell_in.cell_valid[1] && cell_in.valid[1];
    end
  end

  always_ff @(posedge clk) begin
    second_data_q   <= cell_in.data[1];
    second_sop_q    <= cell_in.sop[1];
    second_eop_q    <= cell_in.eop[1];
    second_nbytes_q <= cell_in.nbytes[1];
    second_split_q  <= cell_in.split[1];
    second_uerr_q   <= cell_in.uerr[1];
  end

  always_ff @(posedge clk) begin
    beat_data_q   <= cell_in.data[0];
    beat_sop_q    <= cell_in.sop[0];
    beat_eop_q    <= cell_in.eop[0];
    beat_nbytes_q <= cell_in.nbytes[0];
    beat_split_q  <= cell_in.split[0];
    beat_uerr_q   <= cell_in.uerr[0];
    beat_kill_q   <= cell_in.kill[0];
    beat_src_q    <= cell_in.src_port;
  end

  // arrival and reassembly contexts
  logic                                         reinit;
  logic                                         alloc;
  logic                                         alloc_second;
  logic      [POOL_CELL_W-1:0]                  free_head;
  logic      [POOL_CELL_W-1:0]                  free_second;
  logic      [    CELLS_W-1:0]                  free_count;
  logic                                         bank0_write;
  logic      [POOL_CELL_W-1:0]                  bank0_cell;
  logic      [   2*BEAT_W-1:0]                  bank0_data;
  logic                                         bank1_write;
  logic      [POOL_CELL_W-1:0]                  bank1_cell;
  logic      [   2*BEAT_W-1:0]                  bank1_data;
  logic      [            1:0]                  side_write;
  logic      [            1:0][POOL_CELL_W-1:0] side_cell;
  logic      [            1:0]                  side_beat;
  logic      [            1:0][            7:0] side_value;
  wk_mps_e   [            1:0]                  side_split;
  logic                                         class_write;
  logic      [POOL_CELL_W-1:0]                  class_cell;
  wk_class_e                                    class_value;
  logic                                         chain_valid;
  logic      [POOL_CELL_W-1:0]                  chain_tail;
  logic      [POOL_CELL_W-1:0]                  chain_cell;
  logic                                         done_valid;
  logic                                         done_drop;
  logic      [POOL_CELL_W-1:0]                  done_first;
  logic      [POOL_CELL_W-1:0]                  done_last;
  logic      [    CELLS_W-1:0]                  done_cells;
  logic      [     PORT_W-1:0]                  done_src;
  // verilator lint_off UNUSEDSIGNAL
  // the class of a completed unit only picks a release queue at output 8
  wk_class_e                                    done_cls;
  // verilator lint_on UNUSEDSIGNAL
  logic      [            2:0]                  done_tlps;
  logic                                         drop_valid;
  logic                                         drop_unit;
  logic      [POOL_CELL_W-1:0]                  drop_first;
  logic      [POOL_CELL_W-1:0]                  drop_last;
  logic      [    CELLS_W-1:0]                  drop_cells;
  logic      [     PORT_W-1:0]                  drop_src;
  wk_class_e                                    drop_cls;
  logic                                         drop_contained;
  wk_class_e [  NUM_PORTS-1:0]                  context_cls;
  logic                                         context_drop;
  logic      [     PORT_W-1:0]                  context_port;
  logic      [  NUM_PORTS-1:0]                  context_busy;
  logic                                         drop_pending;
  logic                                         protocol_error;

  // verilator lint_off UNUSEDSIGNAL
  // output 8 has no scan of its pool
  logic      [  NUM_PORTS-1:0][POOL_CELL_W-1:0] context_first;
  logic      [  NUM_PORTS-1:0][    CELLS_W-1:0] context_cells;
  logic      [     QUEUES-1:0][POOL_CELL_W-1:0] queue_tail;
  logic      [POOL_CELL_W-1:0]                  walk_next;
  logic      [ CELL_BEATS-1:0]                  probe_valid;
  logic      [ CELL_BEATS-1:0]                  probe_sop;
  logic      [ CELL_BEATS-1:0]                  probe_eop;
  wk_class_e                                    probe_cls;
  logic                                         open_bad;
  // verilator lint_on UNUSEDSIGNAL

  wk_reasm_arrive u_arrive (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase_q),
      .reinit        (reinit),
      .cell_start    (cell_start),
      .beat_cell     (beat_cell_q),
      .beat_valid    (beat_valid_q),
      .beat_data     (beat_data_q),
      .beat_sop      (beat_sop_q),
      .beat_eop      (beat_eop_q),
      .beat_nbytes   (beat_nbytes_q),
      .beat_split    (beat_split_q),
      .beat_uerr     (beat_uerr_q),
      .beat_kill     (beat_kill_q),
      .beat_src      (beat_src_q),
      .second_start  (second_start),
      .second_cell   (second_cell_q),
      .second_valid  (second_valid_q),
      .second_data   (second_data_q),
      .second_sop    (second_sop_q),
      .second_eop    (second_eop_q),
      .second_nbytes (second_nbytes_q),
      .second_split  (second_split_q),
      .second_uerr   (second_uerr_q),
      .alloc         (alloc),
      .alloc_second  (alloc_second),
      .free_head     (free_head),
      .free_second   (free_second),
      .free_count    (free_count),
      .bank0_write   (bank0_write),
      .bank0_cell    (bank0_cell),
      .bank0_data    (bank0_data),
      .bank1_write   (bank1_write),
      .bank1_cell    (bank1_cell),
      .bank1_data    (bank1_data),
      .side_write    (side_write),
      .side_cell     (side_cell),
      .side_beat     (side_beat),
      .side_value    (side_value),
      .side_split    (side_split),
      .class_write   (class_write),
      .class_cell    (class_cell),
      .class_value   (class_value),
      .chain_valid   (chain_valid),
      .chain_tail    (chain_tail),
      .chain_cell    (chain_cell),
      .done_valid    (done_valid),
      .done_drop     (done_drop),
      .done_first    (done_first),
      .done_last     (done_last),
      .done_cells    (done_cells),
      .done_src      (done_src),
      .done_cls      (done_cls),
      .done_tlps     (done_tlps),
      .drop_valid    (drop_valid),
      .drop_unit     (drop_unit),
      .drop_first    (drop_first),
      .drop_last     (drop_last),
      .drop_cells    (drop_cells),
      .drop_src      (drop_src),
      .drop_cls      (drop_cls),
      .drop_contained(drop_contained),
      .context_drop  (context_drop),
      .context_port  (context_port),
      .context_busy  (context_busy),
      .context_cls   (context_cls),
      .context_first (context_first),
      .context_cells (context_cells),
      .drop_pending  (drop_pending),
      .protocol_error(protocol_error)
  );

  // free list and release queues
  logic                                    release_valid;
  logic [    QUEUE_W-1:0]                  release_queue;
  logic                                    discard_valid;
  logic                                    take_valid;
  logic                                    take_two;
  logic [    QUEUE_W-1:0]                  take_queue;
  logic [POOL_CELL_W-1:0]                  take_cell;
  logic [POOL_CELL_W-1:0]                  take_last;
  logic [     QUEUES-1:0][POOL_CELL_W-1:0] queue_head;
  logic [     QUEUES-1:0]                  queue_valid;
  logic [     QUEUES-1:0][POOL_CELL_W-1:0] queue_next;
  logic [     QUEUES-1:0]                  queue_more;
  logic [POOL_CELL_W-1:0]                  walk_cell;
  logic                                    list_collision;

  assign release_valid = done_valid && !done_drop;
  assign discard_valid = done_valid && done_drop;
  assign release_queue = (QUEUES > 1) ? QUEUE_W'(done_cls) : '0;

  wk_reasm_list #(
      .QUEUES(QUEUES)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .reinit       (reinit),
      .alloc        (alloc),
      .alloc_second (alloc_second),
      .free_head    (free_head),
      .free_second  (free_second),
      .free_count   (free_count),
      .chain_valid  (chain_valid),
      .chain_tail   (chain_tail),
      .chain_cell   (chain_cell),
      .release_valid(release_valid),
      .release_queue(release_queue),
      .release_first(done_first),
      .release_last (done_last),
      .discard_valid(discard_valid),
      .discard_first(done_first),
      .discard_last (done_last),
      .discard_cells(done_cells),
      .take_valid   (take_valid),
      .take_two     (take_two),
      .take_queue   (take_queue),
      .take_cell    (take_cell),
      .take_last    (take_last),
      .drop_valid   (drop_valid),
      .drop_first   (drop_first),
      .drop_last    (drop_last),
      .drop_cells   (drop_cells),
      .queue_head   (queue_head),
      .queue_valid  (queue_valid),
      .queue_next   (queue_next),
      .queue_more   (queue_more),
      .queue_tail   (queue_tail),
      .walk_cell    (walk_cell),
      .walk_next    (walk_next),
      .collision    (list_collision)
  );

  // reader and output stage
  logic                                        read0;
  logic                                        read1;
  logic      [POOL_CELL_W-1:0]                 read_cell;
  logic                                        rvalid0;
  logic                                        rvalid1;
  logic      [   2*BEAT_W-1:0]                 rdata0;
  logic      [   2*BEAT_W-1:0]                 rdata1;
  logic                                        sbe0;
  logic      [POOL_CELL_W-1:0]                 read_addr0;
  logic      [POOL_CELL_W-1:0]                 read_addr1;
  logic                                        sbe1;
  logic                                        dbe0;
  logic                                        dbe1;
  logic                                        reader_stop;
  logic                                        force_abort;
  logic                                        abort;
  logic                                        reader_idle;
  logic                                        abort_busy;
  logic                                        overflow;
  logic                                        tlp_gone;
  wk_class_e                                   gone_cls;
  logic                                        error_valid;
  logic                                        kill_valid;
  logic                                        error_hdr_valid;
  logic      [     BEAT_W-1:0]                 error_hdr;
  logic      [NUM_CLASSES-1:0][FIFO_BAD_W-1:0] fifo_bad;

  wk_reasm_read #(
      .OUTPUT    (OUTPUT),
      .FIFO_BAD_W(FIFO_BAD_W)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase_q),
      .side_write     (side_write),
      .side_cell      (side_cell),
      .side_beat      (side_beat),
      .side_value     (side_value),
      .side_split     (side_split),
      .class_write    (class_write),
      .class_cell     (class_cell),
      .class_value    (class_value),
      .release_valid  (release_valid),
      .release_first  (done_first),
      .release_src    (done_src),
      .release_queue  (release_queue),
      .queue_head     (queue_head),
      .queue_valid    (queue_valid),
      .queue_next     (queue_next),
      .queue_more     (queue_more),
      .keep_scrub     (scrub[0].req),
      .take_valid     (take_valid),
      .take_two       (take_two),
      .take_queue     (take_queue),
      .take_cell      (take_cell),
      .take_last      (take_last),
      .read0          (read0),
      .read1          (read1),
      .read_cell      (read_cell),
      .rvalid0        (rvalid0),
      .rdata0         (rdata0),
      .dbe0           (dbe0),
      .rvalid1        (rvalid1),
      .rdata1         (rdata1),
      .dbe1           (dbe1),
      .host_ready     (host_ready),
      .tlp_out        (tlp_out),
      .left_valid     (ledger.left_valid),
      .left_cls       (ledger.left_cls),
      .hold           (contain.blocked[OUTPUT]),
      .stop           (reader_stop),
      .force_abort    (force_abort),
      .abort          (abort),
      .idle           (reader_idle),
      .abort_busy     (abort_busy),
      .overflow       (overflow),
      .tlp_gone       (tlp_gone),
      .gone_cls       (gone_cls),
      .error_valid    (error_valid),
      .kill_valid     (kill_valid),
      .refund_valid   (ledger.refund_valid),
      .refund_cls     (ledger.refund_cls),
      .refund_hdr     (ledger.refund_hdr),
      .refund_data    (ledger.refund_data),
      .error_hdr_valid(error_hdr_valid),
      .error_hdr      (error_hdr),
      .probe_cell     (walk_cell),
      .probe_valid    (probe_valid),
      .probe_sop      (probe_sop),
      .probe_eop      (probe_eop),
      .probe_cls      (probe_cls),
      .open_bad       (open_bad),
      .fifo_bad       (fifo_bad)
  );

  localparam int SCRUB_ADDR_W = scrub[0].ADDR_W;

  logic [POOL_CELL_W-1:0] scrub_addr0;
  logic [POOL_CELL_W-1:0] scrub_addr1;

  // pool banks, bank 0 holds beats 0 and 1 of a cell, bank 1 beats 2 and 3
  wk_ecc_ram #(
      .WORDS (POOL_CELLS),
      .DATA_W(2 * BEAT_W)
  ) u_bank0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (bank0_write || read0),
      .we        (bank0_write),
      .addr      (bank0_write ? bank0_cell : read_cell),
      .wdata     (bank0_data),
      .rvalid    (rvalid0),
      .rdata     (rdata0),
      .rd_sbe    (sbe0),
      .rd_dbe    (dbe0),
      .rd_addr   (read_addr0),
      .scrub_req (scrub[0].req),
      .scrub_ack (scrub[0].ack),
      .scrub_addr(scrub_addr0),
      .scrub_sbe (scrub[0].sbe),
      .scrub_dbe (scrub[0].dbe),
      .init_done (scrub[0].init_done)
  );

  wk_ecc_ram #(
      .WORDS (POOL_CELLS),
      .DATA_W(2 * BEAT_W)
  ) u_bank1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (bank1_write || read1),
      .we        (bank1_write),
      .addr      (bank1_write ? bank1_cell : read_cell),
      .wdata     (bank1_data),
      .rvalid    (rvalid1),
      .rdata     (rdata1),
      .rd_sbe    (sbe1),
      .rd_dbe    (dbe1),
      .rd_addr   (read_addr1),
      .scrub_req (scrub[1].req),
      .scrub_ack (scrub[1].ack),
      .scrub_addr(scrub_addr1),
      .scrub_sbe (scrub[1].sbe),
      .scrub_dbe (scrub[1].dbe),
      .init_done (scrub[1].init_done)
  );

  assign scrub[0].addr = SCRUB_ADDR_W'(scrub_addr0);
  assign scrub[1].addr = SCRUB_ADDR_W'(scrub_addr1);
  assign scrub[0].rd_sbe = sbe0;
  assign scrub[0].rd_dbe = dbe0;
  assign scrub[1].rd_sbe = sbe1;
  assign scrub[1].rd_dbe = dbe1;
  assign scrub[0].rd_addr = SCRUB_ADDR_W'(read_addr0);
  assign scrub[1].rd_addr = SCRUB_ADDR_W'(read_addr1);

  // pool space, one cell taken by every granted cell and given back as cells are freed
  logic [CELLS_W-1:0] available_q;
  logic [CELLS_W-1:0] freed;

  // a taken cell and a discarded unit can return in the same cycle
  always_comb begin
    freed = '0;
    if (discard_valid) freed = done_cells;
    if (take_valid) freed = freed + CELLS_W'(take_two) + CELLS_W'(1);
    else if (drop_valid) freed = freed + drop_cells;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) available_q <= CELLS_W'(POOL_CELLS);
    else
      available_q <= available_q + freed - CELLS_W'(credit.rsv_valid) -
        CELLS_W'(credit.rsv_valid && credit.rsv_need_second.valid);
  end

  assign credit.pool_ok  = available_q != '0 && scrub[0].init_done && scrub[1].init_done;
  assign credit.pool_two = available_q > CELLS_W'(1) && scrub[0].init_done && scrub[1].init_done;

  // tlps held in the pool by class, counted as discards when the pool is dropped
  logic [NUM_CLASSES-1:0][HELD_W-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      held_q <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        logic gone;
        gone = tlp_gone && gone_cls == wk_class_e'(cls) && held_q[cls] != '0;
        held_q[cls] <= held_q[cls] - HELD_W'(gone) +
            ((release_valid && done_cls == wk_class_e'(cls)) ? HELD_W'(done_tlps) : '0);
      end
    end
  end

  // The sequencer forces a step that has not ended in its time. A forced output acts
  // without waiting for cells still on their way, drops a beat its egress has not
  // taken, and raises done while its discards are still being reported.
  logic force_step;

  assign force_step = contain.reasm_force && contain.reasm_valid;

  // containment step 3
  typedef enum logic [2:0] {
    C_IDLE,
    C_SETTLE,
    C_WAIT,
    C_COUNT,
    C_DONE
  } contain_e;

  contain_e              contain_q;
  logic     [PORT_W-1:0] port_q;
  logic                  own_q;
  logic                  settled;
  logic                  act;
  logic                  scan_done;

  always_comb begin
    settled = 1'b1;
    for (int stage = 0; stage < SETTLE; stage++) begin
      if (settle_valid_q[stage] && (own_q || settle_src_q[stage] == port_q)) settled = 1'b0;
    end
  end

  assign act = contain_q == C_SETTLE && (settled || force_step) && phase_q == 2'd3 &&
      (own_q ? reader_idle : !drop_pending) && (scan_done || force_step);

  // tlps that hold a flagged word, counted as uncorrectable when they are dropped
  localparam int SCAN_W = POOL_CELL_W + 3;

  logic [NUM_CLASSES-1:0][SCAN_W-1:0] queue_hits;
  logic [NUM_CLASSES-1:0][SCAN_W-1:0] context_hits;
  // verilator lint_off UNUSEDSIGNAL
  // only the checker looks at the walk
  logic                               scan_walking;
  // verilator lint_on UNUSEDSIGNAL

  if (OUTPUT != HOST_PORT) begin : g_scan
    wk_reasm_scan u_scan (
        .clk          (clk),
        .rst_n        (rst_n),
        .reinit       (reinit),
        .bank_write   ({bank1_write, bank0_write}),
        .bank_cell    ({bank1_cell, bank0_cell}),
        .scrub_dbe    ({scrub[1].dbe, scrub[0].dbe}),
        .scrub_cell   ({scrub_addr1, scrub_addr0}),
        .request      (contain_q == C_SETTLE),
        .own          (own_q),
        .step_port    (port_q),
        .ready        (settled && (reader_idle || !own_q)),
        .force_step   (force_step),
        .done         (scan_done),
        .queue_valid  (queue_valid[0]),
        .queue_head   (queue_head[0]),
        .queue_tail   (queue_tail[0]),
        .context_busy (context_busy),
        .context_first(context_first),
        .context_cells(context_cells),
        .context_cls  (context_cls),
        .walk_cell    (walk_cell),
        .walk_next    (walk_next),
        .probe_valid  (probe_valid),
        .probe_sop    (probe_sop),
        .probe_eop    (probe_eop),
        .probe_cls    (probe_cls),
        .open_bad     (open_bad),
        .walking      (scan_walking),
        .queue_count  (queue_hits),
        .context_count(context_hits)
    );
  end else begin : g_no_scan
    // output 8 is never contained, and the reader finds every error in its pool
    assign scan_done    = 1'b1;
    assign scan_walking = 1'b0;
    assign walk_cell    = '0;
    assign queue_hits   = '0;
    assign context_hits = '0;
  end

  assign reinit = act && own_q;
  assign abort = reinit;
  assign context_drop = act && !own_q;
  assign context_port = port_q;
  assign reader_stop = contain_q != C_IDLE && own_q;
  assign force_abort = force_step && own_q;

  assign ledger.clear = reinit;
  assign ledger.purge_valid = context_drop;
  assign ledger.purge_src = port_q;

  // discards to report, one tlp a cycle, where drops at arrival count against the
  // input they came from and pool errors and a dropped pool against this port
  typedef struct packed {
    logic [PORT_W-1:0] port;
    wk_discard_e       kind;
    logic [2:0]        count;
  } record_t;

  record_t                                  record_in;
  record_t                                  record;
  logic                                     record_push;
  logic                                     record_valid;
  logic                                     record_take;
  logic                                     record_ready;
  logic    [            2:0]                record_sent_q;
  logic    [  BACKLOG_W-1:0]                uncorr_q;
  logic    [NUM_CLASSES-1:0][BACKLOG_W-1:0] dropped_q;
  logic                                     pending;
  logic                                     send_record;
  logic                                     send_uncorr;
  logic    [  BACKLOG_W-1:0]                killed_q;
  logic                                     send_killed;
  logic    [NUM_CLASSES-1:0]                send_dropped;

  // at the drop of the pool, tlps with a bad beat in the fifo or a marked word in the pool move
  // from their class to the uncorrectable count
  logic    [NUM_CLASSES-1:0][BACKLOG_W-1:0] busy_count;
  logic    [NUM_CLASSES-1:0][BACKLOG_W-1:0] uncorr_class;
  logic    [  BACKLOG_W-1:0]                uncorr_held;

  always_comb begin
    uncorr_held = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      busy_count[cls] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        busy_count[cls] += BACKLOG_W'(context_busy[port] && context_cls[port] == wk_class_e'(cls));
      end
      uncorr_class[cls] = BACKLOG_W'(fifo_bad[cls]) + BACKLOG_W'(queue_hits[cls]) +
          BACKLOG_W'(context_hits[cls]);
      uncorr_held += uncorr_class[cls];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // only in_ready of the record fifo matters, an overflow is reported as an error
  logic [2:0] record_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    record_push = 1'b0;
    record_in   = '{port: done_src, kind: DISCARD_UNCORR, count: done_tlps};
    if (discard_valid) begin
      record_push = 1'b1;
    end else if (drop_valid && drop_unit) begin
      record_push = 1'b1;
      record_in = '{
          port: drop_src,
          kind: drop_contained ? wk_discard_e'(drop_cls) : DISCARD_UNCORR,
          count: 3'd1
      };

      // a partial tlp holding a flagged word counts against this output's port
      if (drop_contained && context_hits != '0) begin
        record_in.port = PORT_W'(OUTPUT);
        record_in.kind = DISCARD_UNCORR;
      end
    end
  end

  wk_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(4)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_push),
      .in_ready (record_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(record_take),
      .out_data (record),
      .count    (record_count)
  );

  assign send_record = record_valid;
  assign send_uncorr = !send_record && uncorr_q != '0;
  assign send_killed = !send_record && !send_uncorr && killed_q != '0;
  always_comb begin
    send_dropped = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      send_dropped[cls] = !send_record && !send_uncorr && !send_killed && dropped_q[cls] != '0 &&
          (send_dropped == '0);
    end
  end

  assign record_take = send_record && record_sent_q + 1'b1 >= record.count;
  assign pending = record_valid || uncorr_q != '0 || killed_q != '0 || dropped_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_sent_q <= '0;
      uncorr_q      <= '0;
      killed_q      <= '0;
      dropped_q     <= '0;
    end else begin
      if (record_take) record_sent_q <= '0;
      else if (send_record) record_sent_q <= record_sent_q + 1'b1;

      uncorr_q <= uncorr_q + BACKLOG_W'(error_valid) - BACKLOG_W'(send_uncorr) +
          (reinit ? uncorr_held : '0);
      killed_q <= killed_q + BACKLOG_W'(kill_valid) - BACKLOG_W'(send_killed);

      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        dropped_q[cls] <= dropped_q[cls] - BACKLOG_W'(send_dropped[cls]) +
            (reinit ? BACKLOG_W'(held_q[cls]) - BACKLOG_W'(tlp_gone && gone_cls == wk_class_e'(cls))
                + busy_count[cls] - uncorr_class[cls] : '0);
      end
    end
  end

  always_comb begin
    discard.valid = send_record || send_uncorr || send_killed || |send_dropped;
    discard.port  = PORT_W'(OUTPUT);
    discard.kind  = DISCARD_UNCORR;
    if (send_record) begin
      discard.port = record.port;
      discard.kind = record.kind;
    end else if (send_killed) begin
      // a killed host request counts against the host port
      discard.port = PORT_W'(HOST_PORT);
      discard.kind = DISCARD_NONPOSTED;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (send_dropped[cls]) discard.kind = wk_discard_e'(cls);
      end
    end
  end

  assign contain.discard_pulse[OUTPUT] = discard.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contain_q <= C_IDLE;
      port_q    <= '0;
      own_q     <= 1'b0;
    end else begin
      unique case (contain_q)
        C_IDLE: begin
          if (contain.reasm_valid) begin
            contain_q <= C_SETTLE;
            port_q    <= contain.reasm_port;
            own_q     <= contain.reasm_port == PORT_W'(OUTPUT);
          end
        end
        C_SETTLE: begin
          if (!contain.reasm_valid) contain_q <= C_IDLE;
          else if (act) contain_q <= C_WAIT;
        end
        C_WAIT: begin
          if (!contain.reasm_valid) contain_q <= C_IDLE;
          else if (own_q ? !abort_busy : !ledger.purge_busy) contain_q <= C_COUNT;
        end
        C_COUNT: begin
          if (!contain.reasm_valid) contain_q <= C_IDLE;
          else if ((!pending || force_step) && !reinit) contain_q <= C_DONE;
        end
        C_DONE:  if (!contain.reasm_valid) contain_q <= C_IDLE;
        default: contain_q <= C_IDLE;
      endcase
    end
  end

  assign contain.reasm_done[OUTPUT] = contain_q == C_DONE && contain.reasm_valid;

  // unit completions toward the ledger
  assign ledger.unit_valid = done_valid || (drop_valid && drop_unit);
  assign ledger.unit_src = done_valid ? done_src : drop_src;
  assign ledger.unit_drop = !done_valid || done_drop;

  // errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse <= '0;
      err.hdr_valid   <= 1'b0;
    end else begin
      err.event_pulse <= '0;
      err.event_pulse[ERR_UNCORR_INTERNAL] <= error_valid || protocol_error || list_collision ||
          overflow || (record_push && !record_ready);
      err.hdr_valid <= error_valid && error_hdr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) err.hdr <= error_hdr;
  end

endmodule
