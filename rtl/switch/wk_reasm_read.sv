module wk_reasm_read
  import wk_pkg::*;
#(
    parameter  int OUTPUT     = 0,
    parameter  int FIFO_BAD_W = 4,
    localparam int QUEUES     = (OUTPUT == HOST_PORT) ? NUM_CLASSES : 1,
    localparam int QUEUE_W    = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,

    // per-beat sideband of arriving cells, one beat a cycle per lane
    input logic      [            1:0]                  side_write,
    input logic      [            1:0][POOL_CELL_W-1:0] side_cell,
    input logic      [            1:0]                  side_beat,
    input logic      [            1:0][            7:0] side_value,
    input wk_mps_e   [            1:0]                  side_split,
    input logic                                         class_write,
    input logic      [POOL_CELL_W-1:0]                  class_cell,
    input wk_class_e                                    class_value,

    // units released in phase 1 or 2, their input feeds the ordering stamps of output 8
    // verilator lint_off UNUSEDSIGNAL
    input logic                   release_valid,
    input logic [POOL_CELL_W-1:0] release_first,
    input logic [     PORT_W-1:0] release_src,
    input logic [    QUEUE_W-1:0] release_queue,
    // verilator lint_on UNUSEDSIGNAL

    // release queues
    input  logic [     QUEUES-1:0][POOL_CELL_W-1:0] queue_head,
    input  logic [     QUEUES-1:0]                  queue_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only a root-port output reads a second cell
    input  logic [     QUEUES-1:0][POOL_CELL_W-1:0] queue_next,
    input  logic [     QUEUES-1:0]                  queue_more,
    input  logic                                    keep_scrub,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    take_valid,
    output logic                                    take_two,
    output logic [    QUEUE_W-1:0]                  take_queue,
    output logic [POOL_CELL_W-1:0]                  take_cell,
    output logic [POOL_CELL_W-1:0]                  take_last,

    // pool reads, bank 0 in phase 0 and bank 1 in phase 2, and bank 0 of a second short cell in
    // phase 1
    output logic                   read0,
    output logic                   read1,
    output logic [POOL_CELL_W-1:0] read_cell,
    input  logic                   rvalid0,
    input  logic [   2*BEAT_W-1:0] rdata0,
    input  logic                   dbe0,
    input  logic                   rvalid1,
    input  logic [   2*BEAT_W-1:0] rdata1,
    input  logic                   dbe1,

    // verilator lint_off UNUSEDSIGNAL
    // per-class ready exists on every output but only output 8 has classes to choose from
    input logic [NUM_CLASSES-1:0] host_ready,
    // verilator lint_on UNUSEDSIGNAL

    wk_tlp_if.src tlp_out,

    output logic      left_valid,
    output wk_class_e left_cls,

    // containment, and a blocked port that takes nothing
    input  logic hold,
    input  logic stop,
    input  logic force_abort,
    input  logic abort,
    output logic idle,
    output logic abort_busy,

    output logic      overflow,
    output logic      tlp_gone,
    output wk_class_e gone_cls,
    output logic      error_valid,

    // a killed host request dropped whole, and the credits it had consumed
    output logic                          kill_valid,
    output logic                          refund_valid,
    output wk_class_e                     refund_cls,
    output logic      [ HDR_CREDIT_W-1:0] refund_hdr,
    output logic      [DATA_CREDIT_W-1:0] refund_data,

    output logic              error_hdr_valid,
    output logic [BEAT_W-1:0] error_hdr,

    // containment scan of the held cells, and the tlps whose bad beats wait in the fifo
    input  logic      [POOL_CELL_W-1:0]                 probe_cell,
    output logic      [ CELL_BEATS-1:0]                 probe_valid,
    output logic      [ CELL_BEATS-1:0]                 probe_sop,
    output logic      [ CELL_BEATS-1:0]                 probe_eop,
    output wk_class_e                                   probe_cls,
    output logic                                        open_bad,
    output logic      [NUM_CLASSES-1:0][FIFO_BAD_W-1:0] fifo_bad
);

  localparam int FIFO_DEPTH = 12;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int STAMP_W = 8;
  localparam bit SECOND_READ = OUTPUT != HOST_PORT;

  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    logic       kill;
    logic [3:0] nbytes;
  } side_t;

  typedef struct packed {
    logic [BEAT_W-1:0]   data;
    logic                sop;
    logic                eop;
    logic [NBYTES_W-1:0] nbytes;
    logic                bad;
    logic                kill;
    wk_mps_e             split;
    logic                unit_end;
    wk_class_e           cls;
    logic [PORT_W-1:0]   src;
  } entry_t;

  function automatic wk_tlp_meta_t meta_of(input logic [BEAT_W-1:0] hdr, input wk_mps_e split,
                                           input logic [PORT_W-1:0] src);
    wk_tlp_meta_t meta;
    logic [4:0] kind;
    kind = tlp_type(hdr);
    meta = '0;
    meta.dest = PORT_W'(OUTPUT);
    if (kind[4:3] == TYPE_MSG_HI || (tlp_fmt(
            hdr
        ) == FMT_3DW_DATA && kind == TYPE_MEM) || (tlp_fmt(
            hdr
        ) == FMT_4DW_DATA && kind == TYPE_MEM)) begin
      meta.cls = CLS_P;
    end else if (kind == TYPE_CPL || kind == TYPE_CPL_LOCKED) begin
      meta.cls = CLS_CPL;
    end else begin
      meta.cls = CLS_NP;
    end
    meta.ro = tlp_ro(hdr);
    meta.ido = tlp_ido(hdr);
    meta.order_id = (meta.cls == CLS_CPL) ? cpl_completer_id(hdr) : tlp_requester_id(hdr);
    meta.split = split;
    meta.poisoned = tlp_ep(hdr);
    meta.src = src;
    return meta;
  endfunction

  function automatic logic [1:0] last_beat(input side_t [CELL_BEATS-1:0] side);
    logic [1:0] last;
    last = '0;
    for (int beat = 0; beat < CELL_BEATS; beat++) if (side[beat].valid) last = 2'(beat);
    return last;
  endfunction

  // per-cell sideband
  side_t     [POOL_CELLS-1:0][CELL_BEATS-1:0] side_q;
  wk_mps_e   [POOL_CELLS-1:0]                 split_q;
  wk_class_e [POOL_CELLS-1:0]                 class_q;

  always_ff @(posedge clk) begin
    if (class_write) class_q[class_cell] <= class_value;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (side_write[lane]) begin
        side_q[side_cell[lane]][side_beat] <= side_value[lane];
        if (side_beat == 2'd0) split_q[side_cell[lane]] <= side_split[lane];
      end
    end
  end

  // scan probe
  for (genvar beat = 0; beat < CELL_BEATS; beat++) begin : g_probe
    assign probe_valid[beat] = side_q[probe_cell][beat].valid;
    assign probe_sop[beat]   = side_q[probe_cell][beat].sop;
    assign probe_eop[beat]   = side_q[probe_cell][beat].eop;
  end

  assign probe_cls = class_q[probe_cell];

  // output fifo
  entry_t                    push_entry;
  logic                      push;
  // verilator lint_off UNUSEDSIGNAL
  // the source input of a beat is only needed at output 8
  entry_t                    head;
  // verilator lint_on UNUSEDSIGNAL
  logic                      head_valid;
  logic                      head_ready;
  logic   [FIFO_COUNT_W-1:0] fifo_count;
  logic                      fifo_ready;

  wk_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (fifo_count)
  );

  // the queue is chosen in phase 3 and its head cell looked up in phase 0
  logic                        read_valid_q;
  logic      [POOL_CELL_W-1:0] read_cell_q;
  logic      [    QUEUE_W-1:0] read_queue_q;
  side_t     [ CELL_BEATS-1:0] read_side_q;
  wk_mps_e                     read_split_q;
  wk_class_e                   read_cls_q;
  logic      [     PORT_W-1:0] read_src_q;
  logic      [ FIFO_COUNT_W:0] pending_q;

  logic                        candidate;
  logic      [    QUEUE_W-1:0] choice;
  logic      [     PORT_W-1:0] choice_src;
  logic                        select;
  logic                        room;
  logic                        fetch;
  logic      [POOL_CELL_W-1:0] fetch_cell;
  side_t     [ CELL_BEATS-1:0] fetch_side;
  logic      [            2:0] fetch_beats;
  logic                        fetch_ends;
  logic      [            2:0] pushed_beats;

  assign room = ({1'b0, fifo_count} + pending_q) <= (FIFO_COUNT_W + 1)'(FIFO_DEPTH - CELL_BEATS);
  assign select = phase == 2'd3 && !stop && !hold && !abort_busy && room && candidate;
  assign fetch = read_valid_q && phase == 2'd0;
  assign fetch_cell = queue_head[read_queue_q];
  assign fetch_side = side_q[fetch_cell];

  always_comb begin
    fetch_beats = '0;
    fetch_ends  = 1'b0;
    for (int beat = 0; beat < CELL_BEATS; beat++) begin
      fetch_beats += 3'(fetch_side[beat].valid);
      fetch_ends |= fetch_side[beat].valid && fetch_side[beat].eop;
    end
  end

  // A second cell is read when it and the head cell both end within their first
  // two beats. Its bank 0 word is read in phase 1, the bank's scrub cycle, which
  // is left to the scrubber whenever the bank's scrub request waits.
  logic                        second_pick_q;
  logic      [POOL_CELL_W-1:0] second_cell_q;
  logic                        second_read_q;
  side_t     [ CELL_BEATS-1:0] second_side_q;
  wk_mps_e                     second_split_q;
  wk_class_e                   second_cls_q;
  side_t     [ CELL_BEATS-1:0] next_side;
  logic                        second_go;
  logic      [            2:0] second_beats;

  assign next_side = side_q[second_cell_q];
  assign second_go = SECOND_READ && fetch && second_pick_q && !keep_scrub &&
      !fetch_side[2].valid && !fetch_side[3].valid && !next_side[2].valid && !next_side[3].valid;
  assign second_beats = 3'(next_side[0].valid) + 3'(next_side[1].valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_pick_q <= 1'b0;
      second_read_q <= 1'b0;
    end else begin
      if (select) second_pick_q <= SECOND_READ && queue_more[choice];
      else if (phase == 2'd0) second_pick_q <= 1'b0;

      if (second_go) second_read_q <= 1'b1;
      else if (phase == 2'd2) second_read_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) second_cell_q <= queue_next[choice];
    if (second_go) begin
      second_side_q  <= next_side;
      second_split_q <= split_q[second_cell_q];
      second_cls_q   <= class_q[second_cell_q];
    end
  end

  if (OUTPUT == HOST_PORT) begin : g_classes
    logic                               in_unit_q;
    logic [   QUEUE_W-1:0]              unit_queue_q;

    // a read or completion waits until every posted unit that its input released
    // before it has left, and posted units never wait behind the other classes
    logic [POOL_CELLS-1:0][ PORT_W-1:0] unit_src_q;
    logic [POOL_CELLS-1:0][STAMP_W-1:0] unit_stamp_q;
    logic [ NUM_PORTS-1:0][STAMP_W-1:0] released_q;
    logic [ NUM_PORTS-1:0][STAMP_W-1:0] left_q;
    logic [   QUEUE_W-1:0]              last_class_q;
    logic [    QUEUES-1:0]              eligible;
    logic [   QUEUE_W-1:0]              order        [QUEUES];
    logic                               posted_left;

    always_comb begin
      // later posted units may already have passed, so the count can be ahead
      for (int cls = 0; cls < QUEUES; cls++) begin
        logic [ PORT_W-1:0] src;
        logic [STAMP_W-1:0] ahead;
        src = unit_src_q[queue_head[cls]];
        ahead = left_q[src] - unit_stamp_q[queue_head[cls]];
        eligible[cls] = queue_valid[cls] && host_ready[cls] &&
            (wk_class_e'(cls) == CLS_P || !ahead[STAMP_W-1]);
      end
      for (int rank = 0; rank < QUEUES; rank++) begin
        order[rank] = QUEUE_W'((int'(last_class_q) + 1 + rank) % QUEUES);
      end
      candidate = 1'b0;
      choice = unit_queue_q;
      if (in_unit_q) begin
        candidate = queue_valid[unit_queue_q];
      end else begin
        for (int rank = QUEUES - 1; rank >= 0; rank--) begin
          if (eligible[order[rank]]) begin
            candidate = 1'b1;
            choice = order[rank];
          end
        end
      end
      choice_src = in_unit_q ? read_src_q : unit_src_q[queue_head[choice]];
    end

    assign posted_left = head_valid && head_ready && head.unit_end && !abort_busy &&
        head.cls == CLS_P;

    always_ff @(posedge clk) begin
      if (release_valid) begin
        unit_src_q[release_first]   <= release_src;
        unit_stamp_q[release_first] <= released_q[release_src];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        released_q   <= '0;
        left_q       <= '0;
        last_class_q <= '0;
      end else begin
        if (release_valid && release_queue == QUEUE_W'(CLS_P)) begin
          released_q[release_src] <= released_q[release_src] + 1'b1;
        end
        if (posted_left) left_q[head.src] <= left_q[head.src] + 1'b1;
        if (select && !in_unit_q) last_class_q <= choice;
      end
    end

    // a unit of several cells is read to its end before another queue is served
    always_ff @(posedge clk) begin
      if (!rst_n || abort) begin
        in_unit_q    <= 1'b0;
        unit_queue_q <= '0;
      end else if (fetch) begin
        in_unit_q    <= !fetch_ends;
        unit_queue_q <= read_queue_q;
      end
    end
  end else begin : g_single
    assign candidate  = queue_valid[0];
    assign choice     = '0;
    assign choice_src = release_src;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      pending_q    <= '0;
    end else begin
      if (select) read_valid_q <= 1'b1;
      else if (phase == 2'd2) read_valid_q <= 1'b0;
      pending_q <= pending_q + (fetch ? (FIFO_COUNT_W + 1)'(fetch_beats) : '0) +
          (second_go ? (FIFO_COUNT_W + 1)'(second_beats) : '0) - (FIFO_COUNT_W + 1)'(pushed_beats);
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      read_queue_q <= choice;
      read_src_q   <= choice_src;
    end
    if (fetch) begin
      read_cell_q  <= fetch_cell;
      read_side_q  <= fetch_side;
      read_split_q <= split_q[fetch_cell];
      read_cls_q   <= class_q[fetch_cell];
    end
  end


  assign read0 = (read_valid_q && phase == 2'd0) || (second_read_q && phase == 2'd1);
  assign read1 = read_valid_q && phase == 2'd2;
  assign read_cell = (phase == 2'd0) ? fetch_cell : (phase == 2'd1) ? second_cell_q : read_cell_q;
  assign take_valid = read1;
  assign take_two = read1 && second_read_q;
  assign take_queue = read_queue_q;
  assign take_cell = read_cell_q;
  assign take_last = second_read_q ? second_cell_q : read_cell_q;

  // the second cell's word, two cycles after its read in phase 1, is pushed in phases 0 and 1
  logic      [           1:0] second_pipe_q;
  logic                       first_rvalid;
  logic                       second_rvalid;
  logic                       second_active_q;
  logic      [  2*BEAT_W-1:0] second_data_q;
  logic                       second_bad_q;
  side_t     [CELL_BEATS-1:0] second_out_side_q;
  wk_mps_e                    second_out_split_q;
  wk_class_e                  second_out_cls_q;
  logic      [           1:0] second_last_q;

  assign first_rvalid  = rvalid0 && !second_pipe_q[1];
  assign second_rvalid = rvalid0 && second_pipe_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_pipe_q   <= '0;
      second_active_q <= 1'b0;
    end else begin
      second_pipe_q <= {second_pipe_q[0], second_read_q && phase == 2'd1};
      if (second_rvalid) second_active_q <= 1'b1;
      else if (phase == 2'd1) second_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (second_rvalid) begin
      second_data_q      <= rdata0;
      second_bad_q       <= dbe0;
      second_out_side_q  <= second_side_q;
      second_out_split_q <= second_split_q;
      second_out_cls_q   <= second_cls_q;
      second_last_q      <= last_beat(second_side_q);
    end
  end

  // beats into the fifo, one a cycle from phase 2 to phase 1
  logic                       beats_active_q;
  side_t     [CELL_BEATS-1:0] beats_side_q;
  wk_mps_e                    beats_split_q;
  wk_class_e                  beats_cls_q;
  logic      [    PORT_W-1:0] beats_src_q;
  logic      [           1:0] beats_last_q;
  logic                       beats_ends_q;
  logic      [    BEAT_W-1:0] hold_q;
  logic                       hold_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_active_q <= 1'b0;
    end else if (first_rvalid) begin
      beats_active_q <= 1'b1;
    end else if (phase == 2'd1) begin
      beats_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_rvalid) begin
      beats_side_q <= read_side_q;
      beats_split_q <= read_split_q;
      beats_cls_q <= read_cls_q;
      beats_src_q <= read_src_q;
      beats_last_q <= last_beat(read_side_q);
      beats_ends_q  <= |{read_side_q[0].eop, read_side_q[1].eop, read_side_q[2].eop,
                         read_side_q[3].eop};
      hold_q <= rdata0[2*BEAT_W-1:BEAT_W];
      hold_bad_q <= dbe0;
    end else if (rvalid1) begin
      hold_q     <= rdata1[2*BEAT_W-1:BEAT_W];
      hold_bad_q <= dbe1;
    end
  end

  logic      [       1:0] push_beat;
  side_t                  push_side;
  logic      [BEAT_W-1:0] push_data;
  logic                   push_bad;
  logic                   push_slot;
  logic                   from_second;
  logic                   unit_end;
  wk_mps_e                push_split;
  wk_class_e              push_cls;

  assign push_beat   = phase - 2'd2;
  assign from_second = second_active_q && !phase[1];

  always_comb begin
    push_slot  = beats_active_q || first_rvalid;
    push_data  = hold_q;
    push_bad   = hold_bad_q;
    push_side  = beats_side_q[push_beat];
    push_split = beats_split_q;
    push_cls   = beats_cls_q;
    unit_end   = beats_ends_q && beats_last_q == push_beat;
    if (first_rvalid) begin
      push_data  = rdata0[BEAT_W-1:0];
      push_bad   = dbe0;
      push_side  = read_side_q[0];
      push_split = read_split_q;
      push_cls   = read_cls_q;
      unit_end   = read_side_q != '0 && last_beat(read_side_q) == 2'd0 && read_side_q[0].eop;
    end else if (from_second) begin
      push_data  = phase[0] ? second_data_q[2*BEAT_W-1:BEAT_W] : second_data_q[BEAT_W-1:0];
      push_bad   = second_bad_q;
      push_side  = second_out_side_q[phase[0]];
      push_split = second_out_split_q;
      push_cls   = second_out_cls_q;
      unit_end   = second_out_side_q[phase[0]].eop && second_last_q == {1'b0, phase[0]};
    end else if (rvalid1) begin
      push_data = rdata1[BEAT_W-1:0];
      push_bad  = dbe1;
    end

    push = push_slot && push_side.valid;
    push_entry = '{
        data: push_data,
        sop: push_side.sop,
        eop: push_side.eop,
        nbytes: push_side.eop ? NBYTES_W'(push_side.nbytes) + 1'b1 : NBYTES_W'(BEAT_BYTES),
        bad: push_bad,
        kill: push_side.kill,
        split: push_split,
        unit_end: unit_end,
        cls: push_cls,
        src: first_rvalid ? read_src_q : beats_src_q
    };
    pushed_beats = 3'(push);
  end

  // output stage
  logic                      abort_q;
  logic                      open_q;
  logic                      drop_q;
  logic                      bad_q;
  logic         [BEAT_W-1:0] hdr_q;
  wk_tlp_meta_t              meta_q;
  logic                      offered_q;
  logic                      drop_start;
  logic                      dropping;
  logic                      sent;
  logic                      holding;

  // A beat already offered is still handed over, because the egress of a blocked
  // port takes every beat, and a tlp being dropped is dropped to its end.
  assign holding = hold && !offered_q && !drop_q;
  assign abort_busy = abort_q;
  assign drop_start = !abort_q && !holding && head_valid && head.sop && (head.bad || head.kill) &&
      !drop_q;
  assign dropping = drop_q || drop_start;

  always_comb begin
    tlp_out.valid = 1'b0;
    tlp_out.data = head.data;
    tlp_out.sop = head.sop;
    tlp_out.eop = head.eop;
    tlp_out.nbytes = head.nbytes;
    tlp_out.good = 1'b1;
    tlp_out.nullify = bad_q || head.bad;
    tlp_out.meta = head.sop ? meta_of(head.data, head.split, head.src) : meta_q;
    head_ready = 1'b0;
    if (abort_q && force_abort) begin
      head_ready = 1'b1;
    end else if (abort_q && !offered_q) begin
      tlp_out.valid = open_q;
      tlp_out.data = '0;
      tlp_out.sop = 1'b0;
      tlp_out.eop = 1'b1;
      tlp_out.nbytes = NBYTES_W'(BEAT_BYTES);
      tlp_out.nullify = 1'b1;
      tlp_out.meta = meta_q;
      head_ready = 1'b1;
    end else if (abort_q) begin
      // a beat already offered stays until it is taken
      tlp_out.valid = 1'b1;
      tlp_out.nullify = 1'b1;
      head_ready = tlp_out.ready;
    end else if (holding) begin
      head_ready = 1'b0;
    end else if (dropping) begin
      head_ready = 1'b1;
    end else begin
      tlp_out.valid = head_valid;
      head_ready = tlp_out.ready;
    end
  end

  assign sent = tlp_out.valid && tlp_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q   <= 1'b0;
      open_q    <= 1'b0;
      drop_q    <= 1'b0;
      bad_q     <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      offered_q <= tlp_out.valid && !tlp_out.ready && !(abort_q && !offered_q);

      if (abort) abort_q <= 1'b1;
      else if (abort_q && !head_valid && fifo_count == '0 && (!open_q || force_abort) &&
               pending_q == '0) begin
        abort_q <= 1'b0;
      end

      if (sent) open_q <= !tlp_out.eop;
      else if (abort_q && force_abort) open_q <= 1'b0;

      if (abort_q) drop_q <= 1'b0;
      else if (head_valid && dropping) drop_q <= !head.eop;

      if (abort_q || (sent && tlp_out.eop)) bad_q <= 1'b0;
      else if (sent) bad_q <= bad_q || head.bad;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid && head_ready && head.sop && !abort_q) begin
      hdr_q  <= head.data;
      meta_q <= meta_of(head.data, head.split, head.src);
    end
  end

  assign left_valid = head_valid && head_ready && head.unit_end && !abort_q;
  assign left_cls = head.cls;
  assign overflow = push && !fifo_ready;
  // a tlp leaves the held count at its clean end, or at its first bad beat, where
  // it is counted as an uncorrectable discard instead
  assign tlp_gone = error_valid || kill_valid || (head_valid && head_ready && head.eop && !abort_q &&
                                    !(dropping || bad_q || head.bad));
  assign gone_cls = head.cls;
  assign idle = !read_valid_q && !beats_active_q && pending_q == '0 && !second_read_q &&
      second_pipe_q == '0 && !second_active_q;

  // first bad beat of a tlp
  assign error_valid = (drop_start && head.bad) || (sent && !abort_q && head.bad && !bad_q);

  // A tlp whose bad beat is still in the fifo when the pool is dropped has raised no error
  // yet, so such tlps are counted here for the drop to report as uncorrectable. A killed
  // request whose first beat is good leaves without an error, so its later bad beats are left
  // out.
  logic push_bad_q;
  logic push_taint;

  assign push_taint = push_bad_q && !push_side.sop;
  assign open_bad   = push_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) push_bad_q <= 1'b0;
    else if (push) push_bad_q <= !push_side.eop && (push_taint || push_bad);
  end

  if (OUTPUT == HOST_PORT) begin : g_no_bad_count
    // output 8 is never dropped whole
    assign fifo_bad = '0;
  end else begin : g_bad_count
    logic [NUM_CLASSES-1:0][FIFO_BAD_W-1:0] fifo_bad_q;
    logic                                   push_killed_q;
    logic                                   first_bad;

    assign first_bad = push && push_bad && !push_taint && (push_side.sop || !push_killed_q);

    always_ff @(posedge clk) begin
      if (!rst_n || abort) push_killed_q <= 1'b0;
      else if (push && push_side.sop) push_killed_q <= push_side.kill && !push_bad;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || abort) begin
        fifo_bad_q <= '0;
      end else begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          fifo_bad_q[cls] <= fifo_bad_q[cls] +
              FIFO_BAD_W'(first_bad && push_cls == wk_class_e'(cls)) -
              FIFO_BAD_W'(error_valid && head.cls == wk_class_e'(cls));
        end
      end
    end

    // a tlp whose error is raised in this cycle has already left the held count
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
      assign fifo_bad[cls] = fifo_bad_q[cls] -
          FIFO_BAD_W'(error_valid && head.cls == wk_class_e'(cls));
    end
  end

  // a killed request was kept with its unit, so the credits it consumed go back to the ledger
  logic [LEN_W:0] kill_dwords;
  logic           kill_data;

  assign kill_valid = drop_start && !head.bad;
  assign kill_dwords = {tlp_length(head.data) == '0, tlp_length(head.data)};
  assign refund_valid = kill_valid;
  assign refund_cls = meta_of(head.data, head.split, head.src).cls;
  assign refund_hdr = HDR_CREDIT_W'(1);
  assign kill_data = tlp_fmt(head.data) == FMT_3DW_DATA || tlp_fmt(head.data) == FMT_4DW_DATA;
  assign refund_data = kill_data ? DATA_CREDIT_W'((kill_dwords + (LEN_W + 1)'(3)) >> 2) : '0;
  assign error_hdr_valid = !drop_start && !head.sop;
  assign error_hdr = hdr_q;

endmodule
