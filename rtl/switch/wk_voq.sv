module wk_voq
  import wk_pkg::*;
  import wk_reg_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           wk_tlp_if.dst                                tlp_in,
           wk_sched_if.voq                              sched,
           wk_credit_if.input_side                      credit       [     NUM_PORTS],
           wk_cell_if.src                               cell_out,
           wk_depart_if.voq                             depart,
           wk_credit_ret_if.voq                         credit_ret,
           wk_contain_if.unit                           contain,
           wk_discard_if.src                            discard,
           wk_scrub_if.ram                              scrub        [             5],
           wk_err_if.src                                err,
           wk_blk_cfg_if.unit                           blk,
           wk_port_cfg_if.route                         route        [NUM_ROOT_PORTS],
    output logic                   [NUM_ROOT_PORTS-1:0] stall_event,
    output logic                                        cpl_drop,
    output logic                                        cpl_keep,
    output logic                   [        BEAT_W-1:0] cpl_hdr,
    output logic                   [        PORT_W-1:0] cpl_dest,
    output logic                                        flushed_valid,
    output logic                   [        PORT_W-1:0] flushed_port
);

  localparam int UNITS_W = VOQ_CELL_W + 1;
  localparam int FIFO_W = VOQ_CELL_W + BANK_W;
  localparam int TOTAL_W = 12;
  localparam int ACC_HDR_W = 12;
  localparam int ACC_DATA_W = 14;

  wk_order_if ord ();

  // ingress side
  logic                                                           init_done;
  logic                                                           reinit;
  logic                                                           pool_pop;
  logic                                                           pool_ok;
  logic        [    VOQ_CELL_W-1:0]                               pool_cell;
  logic                                                           pool_push;
  logic        [    VOQ_CELL_W-1:0]                               pool_push_cell;
  logic                                                           pool_room;
  logic        [      VOQ_CELL_W:0]                               free_cells;
  logic                                                           free_dbe;
  logic                                                           unit_cell_ok;
  logic        [    VOQ_CELL_W-1:0]                               unit_cell;
  logic                                                           unit_cell_take;
  logic        [               1:0]                               write_push;
  logic        [               1:0][ VOQ_CELL_W-1:0]              write_addr;
  logic        [               1:0][     BANK_W-1:0]              write_data;
  logic                                                           link_req;
  logic        [    VOQ_CELL_W-1:0]                               link_addr;
  logic        [    VOQ_CELL_W-1:0]                               link_data;
  logic                                                           link_ack;
  logic        [    CELL_BEATS-1:0][     BEAT_W-1:0]              stage;
  wk_commit_t                                                     commit;

  // tail side
  logic                                                           ido_cpl_en;
  logic                                                           move_valid;
  wk_unit_t                                                       move_unit;
  logic                                                           move_ready;
  logic                                                           append_valid;
  logic        [          SQ_W-1:0]                               append_sq;
  wk_unit_t                                                       append_unit;
  logic                                                           pack_valid;
  logic        [          SQ_W-1:0]                               pack_sq;
  wk_unit_t                                                       pack_unit;
  wk_unit_t    [        NUM_SQ-1:0]                               tail;
  logic                                                           desc_write;
  logic        [    VOQ_CELL_W-1:0]                               desc_addr;
  wk_unit_t                                                       desc_data;
  logic        [               1:0]                               small_push;
  logic        [               1:0][ VOQ_CELL_W-1:0]              small_addr;
  logic        [               1:0][     BANK_W-1:0]              small_data;
  logic                                                           stored;
  logic                                                           drop_valid;
  wk_class_e                                                      drop_cls;
  logic        [   NEED_DATA_W-1:0]                               drop_data;

  // head side
  logic                                                           take_valid;
  logic                                                           take_two;
  logic                                                           take_next;
  logic        [          SQ_W-1:0]                               take_sq;
  wk_take_e                                                       take_kind;
  wk_mps_e                                                        take_split;
  logic        [        NUM_SQ-1:0]                               completing;
  logic        [        NUM_SQ-1:0]                               completing_next;
  logic        [        NUM_SQ-1:0]                               next_valid;
  wk_unit_t    [        NUM_SQ-1:0]                               next_unit;
  logic        [        NUM_SQ-1:0]                               head_valid;
  wk_unit_t    [        NUM_SQ-1:0]                               head_unit;
  logic        [        NUM_SQ-1:0][ VOQ_CELL_W-1:0]              head_cur;
  logic        [        NUM_SQ-1:0][    CELLS_W-1:0]              head_left;
  logic        [        NUM_SQ-1:0]                               head_started;
  logic        [        NUM_SQ-1:0]                               head_sent;
  wk_mps_e     [        NUM_SQ-1:0]                               head_split;
  logic        [        NUM_SQ-1:0]                               head_corrupt;
  logic        [        NUM_SQ-1:0]                               head_busy;
  logic        [        NUM_SQ-1:0][    UNITS_W-1:0]              unit_count;
  logic                                                           done_valid;
  wk_class_e                                                      done_cls;
  logic        [          TLPS_W:0]                               done_tlps;
  logic        [          TLPS_W:0]                               done_hdr;
  logic        [     NEED_DATA_W:0]                               done_data;
  logic                                                           link_dbe;
  logic                                                           desc_dbe;

  // grants and sends
  logic                                                           grant;
  logic        [        PORT_W-1:0]                               grant_voq;
  logic        [          SQ_W-1:0]                               grant_sq;
  logic        [        NUM_SQ-1:0]                               grant_hit;
  logic        [        NUM_SQ-1:0]                               pair_hit;
  logic        [        NUM_SQ-1:0]                               next_hit;
  logic        [        NUM_SQ-1:0]                               take_hit;
  logic        [        NUM_SQ-1:0]                               seal_next;
  logic        [        NUM_SQ-1:0]                               seal_q;
  logic                                                           second_unoffered;
  logic                                                           grant_pair;
  logic                                                           grant_next;
  wk_mps_e                                                        grant_split;
  logic        [               1:0]                               send_read;
  logic        [               1:0][ VOQ_CELL_W-1:0]              send_addr;
  logic                                                           link_busy;
  logic        [    VOQ_CELL_W-1:0]                               second_cell;
  logic                                                           second_dbe;
  logic                                                           send_free;
  logic        [    VOQ_CELL_W-1:0]                               send_free_cell;

  // reinitialization of input 8 after an error in its queue memories
  logic                                                           send_idle;
  logic                                                           write_quiet;
  logic                                                           np_start;
  logic                                                           host_purge;
  logic                                                           host_empty;
  logic                                                           purge_hold;
  logic                                                           purge_go;
  logic        [   NUM_CLASSES-1:0][  ACC_HDR_W-1:0]              purge_hdr;
  logic        [   NUM_CLASSES-1:0][ ACC_DATA_W-1:0]              purge_data;
  logic        [       TOTAL_W-1:0]                               host_lost_q;

  // flush
  logic                                                           flush_take;
  logic        [          SQ_W-1:0]                               flush_sq;
  wk_take_e                                                       flush_kind;
  logic                                                           flush_free;
  logic        [    VOQ_CELL_W-1:0]                               flush_free_cell;
  logic        [               1:0]                               flush_read;
  logic        [    VOQ_CELL_W-1:0]                               flush_read_addr;
  logic        [               1:0]                               flush_read_grant;
  logic        [               1:0]                               flush_read_back;
  logic        [               1:0]                               flush_push;
  logic        [    VOQ_CELL_W-1:0]                               flush_push_addr;
  logic        [               1:0][     BANK_W-1:0]              flush_push_data;
  logic        [               1:0]                               flush_push_ready;
  logic        [     NUM_PORTS-1:0]                               flushing;
  logic                                                           flush_done;
  logic                                                           flush_stopping;
  logic                                                           discard_idle;

  // banks
  logic        [               1:0]                               bank_req;
  logic        [               1:0]                               bank_we;
  logic        [               1:0][ VOQ_CELL_W-1:0]              bank_addr;
  logic        [               1:0][     BANK_W-1:0]              bank_wdata;
  logic        [               1:0]                               bank_rvalid;
  logic        [               1:0][     BANK_W-1:0]              bank_rdata;
  logic        [               1:0]                               bank_sbe;
  logic        [               1:0]                               bank_dbe;
  logic        [               1:0][            1:0]              walker_pipe_q;
  logic        [               1:0]                               fifo_in_valid;
  logic        [               1:0]                               fifo_in_ready;
  logic        [               1:0][     FIFO_W-1:0]              fifo_in_data;
  logic        [               1:0]                               fifo_out_valid;
  logic        [               1:0]                               fifo_out_ready;
  logic        [               1:0][     FIFO_W-1:0]              fifo_out_data;

  // accounting
  logic        [   NUM_CLASSES-1:0][    TOTAL_W-1:0]              stored_q;
  logic        [NUM_ROOT_PORTS-1:0][NUM_CLASSES-1:0][TOTAL_W-1:0] discard_q;
  logic        [     NUM_PORTS-1:0]                               rcb_128;
  wk_mps_e     [     NUM_PORTS-1:0]                               mps;
  logic        [   NUM_CLASSES-1:0][    TOTAL_W-1:0]              stored_next;
  logic                                                           moved;
  logic                                                           walk_done;
  logic                                                           walk_count;
  logic        [        TLPS_W-1:0]                               walk_tlps;
  logic                                                           left_q;
  logic        [               1:0]                               left_cls_q;
  logic        [          TLPS_W:0]                               left_tlps_q;
  logic        [NUM_ROOT_PORTS-1:0][NUM_CLASSES-1:0][TOTAL_W-1:0] discard_next;
  logic                                                           report;
  logic        [        PORT_W-1:0]                               report_port;
  wk_discard_e                                                    report_kind;
  logic        [   NUM_CLASSES-1:0][  ACC_HDR_W-1:0]              acc_hdr_next;
  logic        [   NUM_CLASSES-1:0][ ACC_DATA_W-1:0]              acc_data_next;
  logic                                                           ret_found;
  logic        [               1:0]                               ret_pick;
  wk_class_e                                                      stored_cls;
  logic                                                           divert_valid;
  logic        [        PORT_W-1:0]                               divert_port;
  wk_class_e                                                      divert_cls;
  logic        [   NUM_CLASSES-1:0][  ACC_HDR_W-1:0]              acc_hdr_q;
  logic        [   NUM_CLASSES-1:0][ ACC_DATA_W-1:0]              acc_data_q;
  logic        [               1:0]                               ret_ptr_q;
  logic                                                           done_ret_q;
  wk_class_e                                                      done_cls_q;
  logic        [          TLPS_W:0]                               done_hdr_q;
  logic        [     NEED_DATA_W:0]                               done_data_q;
  logic                                                           late_commit_q;
  wk_class_e                                                      late_cls_q;

  // nothing enters before every memory of the input is initialized
  assign init_done = scrub[0].init_done && scrub[1].init_done && scrub[2].init_done &&
      scrub[3].init_done && scrub[4].init_done;

  // ingress writes
  wk_voq_write #(
      .INPUT(INPUT)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .reinit        (reinit),
      .init_done     (init_done),
      .tlp_in        (tlp_in),
      .blocked       (contain.blocked),
      .free_cells    (free_cells),
      .mps           (mps),
      .rcb_128       (rcb_128),
      .hold          (purge_hold),
      .quiet         (write_quiet),
      .pool_pop      (pool_pop),
      .pool_ok       (pool_ok),
      .pool_cell     (pool_cell),
      .unit_cell_ok  (unit_cell_ok),
      .unit_cell     (unit_cell),
      .unit_cell_take(unit_cell_take),
      .bank_push     (write_push),
      .bank_addr     (write_addr),
      .bank_data     (write_data),
      .link_req      (link_req),
      .link_addr     (link_addr),
      .link_data     (link_data),
      .link_ack      (link_ack),
      .stage         (stage),
      .commit        (commit)
  );

  wk_voq_free u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .reinit    (reinit),
      .pop       (pool_pop),
      .pop_ok    (pool_ok),
      .pop_cell  (pool_cell),
      .push      (pool_push),
      .push_cell (pool_push_cell),
      .push_room (pool_room),
      .free_cells(free_cells),
      .dbe       (free_dbe),
      .scrub     (scrub[2])
  );

  // sent cells come back in phases 3 and 1, which the flush leaves free
  assign pool_push = send_free || flush_free;
  assign pool_push_cell = send_free ? send_free_cell : flush_free_cell;

  // commit and packing
  wk_voq_tail #(
      .INPUT  (INPUT),
      .UNITS_W(UNITS_W)
  ) u_tail (
      .clk            (clk),
      .rst_n          (rst_n),
      .reinit         (reinit),
      .phase          (sched.phase),
      .commit         (commit),
      .stage          (stage),
      .unit_cell_ok   (unit_cell_ok),
      .unit_cell      (unit_cell),
      .unit_cell_take (unit_cell_take),
      .unit_count     (unit_count),
      .completing     (completing),
      .completing_next(completing_next),
      .grant_seal     (seal_q),
      .posted_count   (ord.posted_count),
      .arrival_count  (ord.arrival_count),
      .initial_credit (ord.initial_credit),
      .flushing       (flushing),
      .ido_cpl_en     (ido_cpl_en),
      .move_valid     (move_valid),
      .move_unit      (move_unit),
      .move_ready     (move_ready),
      .append_valid   (append_valid),
      .append_sq      (append_sq),
      .append_unit    (append_unit),
      .pack_valid     (pack_valid),
      .pack_sq        (pack_sq),
      .pack_unit      (pack_unit),
      .tail           (tail),
      .desc_write     (desc_write),
      .desc_addr      (desc_addr),
      .desc_data      (desc_data),
      .bank_push      (small_push),
      .bank_addr      (small_addr),
      .bank_data      (small_data),
      .posted_in      (ord.posted_in),
      .posted_in_voq  (ord.posted_in_voq),
      .posted_in_hash (ord.posted_in_hash),
      .unit_in        (ord.unit_in),
      .unit_in_voq    (ord.unit_in_voq),
      .stored         (stored),
      .stored_cls     (stored_cls),
      .divert_valid   (divert_valid),
      .divert_port    (divert_port),
      .divert_cls     (divert_cls),
      .drop_valid     (drop_valid),
      .drop_cls       (drop_cls),
      .drop_data      (drop_data),
      .cpl_drop       (cpl_drop),
      .cpl_keep       (cpl_keep),
      .cpl_hdr        (cpl_hdr),
      .cpl_dest       (cpl_dest)
  );

  // head units
  wk_voq_head #(
      .UNITS_W(UNITS_W)
  ) u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .reinit         (reinit),
      .append_valid   (append_valid),
      .append_sq      (append_sq),
      .append_unit    (append_unit),
      .pack_valid     (pack_valid),
      .pack_sq        (pack_sq),
      .pack_unit      (pack_unit),
      .tail           (tail),
      .desc_write     (desc_write),
      .desc_addr      (desc_addr),
      .desc_data      (desc_data),
      .take_valid     (take_valid),
      .take_hit       (take_hit),
      .take_two       (take_two),
      .take_next      (take_next),
      .take_sq        (take_sq),
      .take_kind      (take_kind),
      .take_split     (take_split),
      .completing     (completing),
      .completing_next(completing_next),
      .head_valid     (head_valid),
      .head_unit      (head_unit),
      .head_cur       (head_cur),
      .head_left      (head_left),
      .head_started   (head_started),
      .head_sent      (head_sent),
      .head_split     (head_split),
      .head_corrupt   (head_corrupt),
      .head_busy      (head_busy),
      .link_busy      (link_busy),
      .second_cell    (second_cell),
      .second_dbe     (second_dbe),
      .unit_count     (unit_count),
      .cells          (ord.cells),
      .next_valid     (next_valid),
      .next_unit      (next_unit),
      .hold           (purge_hold),
      .sel_cls        (ord.sel_cls),
      .summary        (ord.head),
      .next_summary   (ord.next),
      .head_new       (ord.head_new),
      .posted_out     (ord.posted_out),
      .posted_out_voq (ord.posted_out_voq),
      .posted_out_tlps(ord.posted_out_tlps),
      .posted_out_hash(ord.posted_out_hash),
      .done_valid     (done_valid),
      .done_cls       (done_cls),
      .done_tlps      (done_tlps),
      .done_hdr       (done_hdr),
      .done_data      (done_data),
      .link_req       (link_req),
      .link_addr      (link_addr),
      .link_data      (link_data),
      .link_ack       (link_ack),
      .link_dbe       (link_dbe),
      .desc_dbe       (desc_dbe),
      .scrub_link     (scrub[3]),
      .scrub_desc     (scrub[4])
  );

  // ordering engine
  assign ord.flushing = flushing;
  assign ord.reinit   = reinit;

  wk_order #(
      .INPUT(INPUT)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .ord        (ord),
      .sched      (sched),
      .credit     (credit),
      .blk        (blk),
      .input_held (contain.held[INPUT]),
      .rcb_128    (rcb_128),
      .stall_event(stall_event)
  );

  // A grant applies to the head shown in phase 3. A voq under flush ignores
  // it, and so does an input from its flush request to its reinitialization,
  // and the reassembly returns what was reserved. Cells granted there would
  // otherwise be sent and freed into the reinitialized free list.
  // The grant is decoded per sub-queue from registers, because the end of the
  // head unit feeds the packing decision and the queue counts in this cycle.
  assign grant_voq = sched.grant_out;

  for (genvar s = 0; s < NUM_SQ; s++) begin : g_grant
    localparam int J = s / NUM_CLASSES;
    localparam wk_class_e C = wk_class_e'(s % NUM_CLASSES);

    assign grant_hit[s] = sched.grant_valid && sched.phase == 2'd0 && grant_voq == PORT_W'(J) &&
        !flush_stopping && !reinit && !flushing[J] && ord.sel_cls[J] == C && head_valid[s] &&
        !head_busy[s];
    assign pair_hit[s] = grant_hit[s] && head_left[s] > CELLS_W'(1);
    assign next_hit[s] = grant_hit[s] && head_left[s] == CELLS_W'(1) && next_valid[s];
    assign take_hit[s] = grant_hit[s] || (flush_take && flush_sq == SQ_W'(s));
  end

  // Tails that a grant in phase 0 may take are sealed from phase 3 on, so
  // that the packing decision of phase 0 does not wait for the grant. They are
  // the head of the selected sub-queue and the second cell offered behind it,
  // unless an append in phase 3 puts a new unit behind them.
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_seal
    localparam int J = s / NUM_CLASSES;
    localparam wk_class_e C = wk_class_e'(s % NUM_CLASSES);

    assign seal_next[s] = ord.sel_cls[J] == C && sched.weight[J] != '0 &&
        !(append_valid && append_sq == SQ_W'(s)) && (unit_count[s] == UNITS_W'(1) ||
        (unit_count[s] == UNITS_W'(2) && sched.need_second[J].valid &&
         !sched.need_second[J].cont));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit || sched.phase != 2'd3) seal_q <= '0;
    else seal_q <= seal_next;
  end

  always_comb begin
    grant_sq = '0;
    for (int s = 0; s < NUM_SQ; s++) grant_sq |= grant_hit[s] ? SQ_W'(s) : '0;
  end

  assign grant = |grant_hit;

  // The second cell of a grant is the next cell of the head unit, or the
  // first cell of the unit behind a head with one cell left. One granted
  // where none was offered would leave its reservation behind.
  assign grant_pair = sched.grant_two && |pair_hit;
  assign grant_next = sched.grant_two && |next_hit;
  assign second_unoffered = sched.grant_valid && sched.grant_two && sched.phase == 2'd0 &&
      grant_voq < PORT_W'(NUM_PORTS) &&
      (!sched.need_second[grant_voq].valid || (grant && !grant_pair && !grant_next));

  assign take_valid = grant || flush_take;
  assign take_two = grant_pair || grant_next;
  assign take_next = grant_next;
  assign take_sq = grant ? grant_sq : flush_sq;
  assign take_kind = grant ? TAKE_SEND : flush_kind;
  assign take_split = ord.sel_split[grant_voq];
  assign grant_split = head_started[grant_sq] ? head_split[grant_sq] : ord.sel_split[grant_voq];

  // cell patterns of both lanes, lane 1 from the unit behind on a grant_next
  logic    [1:0]                      lane_single;
  logic    [1:0][CELL_BEATS-1:0]      lane_valid;
  logic    [1:0][CELL_BEATS-1:0]      lane_sop;
  logic    [1:0][CELL_BEATS-1:0]      lane_eop;
  logic    [1:0][CELL_BEATS-1:0][3:0] lane_bytes;
  logic    [1:0]                      lane_first;
  logic    [1:0]                      lane_last;
  wk_mps_e [1:0]                      lane_split;
  logic    [1:0]                      lane_corrupt;

  always_comb begin
    lane_single  = {1'b0, head_unit[grant_sq].cells == CELLS_W'(1)};
    lane_valid   = {2{head_unit[grant_sq].beat_valid}};
    lane_sop     = {2{head_unit[grant_sq].beat_sop}};
    lane_eop     = {2{head_unit[grant_sq].beat_eop}};
    lane_bytes   = {2{head_unit[grant_sq].beat_bytes}};
    lane_first   = {1'b0, !head_started[grant_sq]};
    lane_last    = {head_left[grant_sq] == CELLS_W'(2), head_left[grant_sq] == CELLS_W'(1)};
    lane_split   = {2{grant_split}};
    lane_corrupt = {2{head_corrupt[grant_sq]}};
    if (grant_next) begin
      lane_single[1]  = next_unit[grant_sq].cells == CELLS_W'(1);
      lane_valid[1]   = next_unit[grant_sq].beat_valid;
      lane_sop[1]     = next_unit[grant_sq].beat_sop;
      lane_eop[1]     = next_unit[grant_sq].beat_eop;
      lane_bytes[1]   = next_unit[grant_sq].beat_bytes;
      lane_first[1]   = 1'b1;
      lane_last[1]    = next_unit[grant_sq].cells == CELLS_W'(1);
      lane_split[1]   = ord.sel_split[grant_voq];
      lane_corrupt[1] = 1'b0;
    end
  end

  wk_voq_send #(
      .INPUT(INPUT)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .reinit       (reinit),
      .phase        (sched.phase),
      .grant        (grant),
      .grant_two    (take_two),
      .grant_next   (grant_next),
      .grant_cell   (head_cur[grant_sq]),
      .next_cell    (next_unit[grant_sq].first),
      .grant_single (lane_single),
      .grant_valid  (lane_valid),
      .grant_sop    (lane_sop),
      .grant_eop    (lane_eop),
      .grant_bytes  (lane_bytes),
      .grant_first  (lane_first),
      .grant_last   (lane_last),
      .grant_split  (lane_split),
      .grant_corrupt(lane_corrupt),
      .grant_np     (grant_sq % SQ_W'(NUM_CLASSES) == SQ_W'(CLS_NP)),
      .second_cell  (second_cell),
      .second_dbe   (second_dbe),
      .read_req     (send_read),
      .read_addr    (send_addr),
      .read_data    (bank_rdata),
      .read_dbe     (bank_dbe),
      .free_valid   (send_free),
      .free_cell    (send_free_cell),
      .idle         (send_idle),
      .np_start     (np_start),
      .purge        (host_purge),
      .empty        (host_empty),
      .cell_out     (cell_out),
      .depart       (depart)
  );

  // containment flush and reinitialization
  wk_voq_flush #(
      .INPUT  (INPUT),
      .UNITS_W(UNITS_W)
  ) u_flush (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_valid (contain.flush_valid),
      .flush_port  (contain.flush_port),
      .purge       (purge_go),
      .send_idle   (send_idle),
      .phase       (sched.phase),
      .ido_cpl_en  (ido_cpl_en),
      .head_valid  (head_valid),
      .head_unit   (head_unit),
      .head_cur    (head_cur),
      .head_busy   (head_busy | {NUM_SQ{link_busy}}),
      .head_corrupt(head_corrupt),
      .unit_count  (unit_count),
      .take_valid  (flush_take),
      .take_sq     (flush_sq),
      .take_kind   (flush_kind),
      .pool_room   (pool_room && sched.phase != 2'd3 && sched.phase != 2'd1),
      .free_valid  (flush_free),
      .free_cell   (flush_free_cell),
      .read_req    (flush_read),
      .read_addr   (flush_read_addr),
      .read_grant  (flush_read_grant),
      .read_back   (flush_read_back),
      .read_data   (bank_rdata),
      .write_push  (flush_push),
      .write_addr  (flush_push_addr),
      .write_data  (flush_push_data),
      .write_ready (flush_push_ready),
      .move_valid  (move_valid),
      .move_unit   (move_unit),
      .move_ready  (move_ready),
      .stopping    (flush_stopping),
      .reinit      (reinit),
      .clear       (ord.clear),
      .clear_voq   (ord.clear_voq),
      .flushing    (flushing),
      .discard_idle(discard_idle),
      .done        (flush_done)
  );

  assign contain.flush_done[INPUT] = flush_done && contain.flush_valid;
  assign flushed_valid = ord.clear;
  assign flushed_port = ord.clear_voq;
  assign contain.discard_pulse[INPUT] = discard.valid;
  assign discard_idle = discard_q == '0 && host_lost_q == '0 && !late_commit_q;

  // Input 8 has no containment. An uncorrectable error in its free list,
  // link or descriptor memory, found by a functional read or by the
  // scrubber, stops it from starting tlps across the crossbar, lets the tlps
  // that have started finish, and then reinitializes it. The tracker ends
  // the requests that were queued.
  if (INPUT == HOST_PORT) begin : g_purge
    logic                                           fault_q;
    logic                                           armed_q;
    logic         [NUM_CLASSES-1:0][ ACC_HDR_W-1:0] held_hdr_q;
    logic         [NUM_CLASSES-1:0][ACC_DATA_W-1:0] held_data_q;
    // verilator lint_off UNUSEDSIGNAL
    // only the charged data credits of the need are kept
    wk_tlp_need_t                                   entering;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) begin
        fault_q <= 1'b0;
        armed_q <= 1'b0;
      end else begin
        if (free_dbe || link_dbe || desc_dbe || scrub[2].dbe || scrub[3].dbe || scrub[4].dbe) begin
          fault_q <= 1'b1;
        end
        if (fault_q && sched.phase == 2'd2) armed_q <= 1'b1;
      end
    end

    // the first selection with the hold in force is made in phase 2, so no
    // tlp starts from the grant after it
    assign purge_hold = fault_q;
    assign purge_go   = armed_q && !(|(head_valid & head_started)) && send_idle && write_quiet;

    // credits charged for the tlps that entered and have not been given back
    assign entering   = tlp_need(tlp_in.data);

    always_comb begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        purge_hdr[c]  = held_hdr_q[c];
        purge_data[c] = held_data_q[c];
        if (tlp_in.valid && tlp_in.ready && tlp_in.sop && tlp_in.meta.cls == wk_class_e'(c)) begin
          purge_hdr[c]  = purge_hdr[c] + 1'b1;
          purge_data[c] = purge_data[c] + ACC_DATA_W'(entering.charged);
        end
        if (done_ret_q && done_cls_q == wk_class_e'(c)) begin
          purge_hdr[c]  = purge_hdr[c] - ACC_HDR_W'(done_hdr_q);
          purge_data[c] = purge_data[c] - ACC_DATA_W'(done_data_q);
        end
        if (drop_valid && drop_cls == wk_class_e'(c)) begin
          purge_hdr[c]  = purge_hdr[c] - 1'b1;
          purge_data[c] = purge_data[c] - ACC_DATA_W'(drop_data);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) begin
        held_hdr_q  <= '0;
        held_data_q <= '0;
      end else begin
        held_hdr_q  <= purge_hdr;
        held_data_q <= purge_data;
      end
    end

    assign host_purge = reinit;

    // Host requests held from their first beat to their departure check or
    // discard. A request whose header was corrupted leaves without a check,
    // so the tracker frees the indices still marked queued whenever the
    // count is zero.
    logic [TAG_INDEX_W:0] requests_q;
    logic [TAG_INDEX_W:0] requests_next;

    always_comb begin
      requests_next = requests_q;
      if (tlp_in.valid && tlp_in.ready && tlp_in.sop && tlp_in.meta.cls == CLS_NP) begin
        requests_next = requests_next + 1'b1;
      end
      if (np_start) requests_next = requests_next - 1'b1;
      if (drop_valid && drop_cls == CLS_NP) requests_next = requests_next - 1'b1;
      if (walk_done && flush_sq % SQ_W'(NUM_CLASSES) == SQ_W'(CLS_NP)) begin
        requests_next = requests_next - (TAG_INDEX_W + 1)'(walk_tlps);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || reinit) requests_q <= '0;
      else requests_q <= requests_next;
    end

    assign host_empty = requests_q == '0;
  end else begin : g_no_purge
    logic unused_idle;

    assign unused_idle = np_start || write_quiet;
    assign host_empty  = 1'b1;
    assign purge_hold  = 1'b0;
    assign purge_go    = 1'b0;
    assign purge_hdr   = '0;
    assign purge_data  = '0;
    assign host_purge  = 1'b0;
  end

  // Bank 0 serves the crossbar in phases 1 and 2 and bank 1 in phases 3 and 0.
  // Writes take the other cycles, and the flush reads only when no write waits.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic xbar_read;
    logic write;
    logic walker_read;

    always_comb begin
      fifo_in_valid[b] = write_push[b] || small_push[b] || flush_push[b];
      if (write_push[b]) fifo_in_data[b] = {write_addr[b], write_data[b]};
      else if (small_push[b]) fifo_in_data[b] = {small_addr[b], small_data[b]};
      else fifo_in_data[b] = {flush_push_addr, flush_push_data[b]};
    end

    assign flush_push_ready[b] = fifo_in_ready[b] && !write_push[b] && !small_push[b];

    // verilator lint_off PINCONNECTEMPTY
    // The occupancy is not needed, the producers never outrun the queue. Three
    // entries, because a two-cell grant holds bank 0 in phases 1 and 2 while
    // small commits can push in phases 0, 1 and 3.
    wk_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(3)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fifo_in_valid[b]),
        .in_ready (fifo_in_ready[b]),
        .in_data  (fifo_in_data[b]),
        .out_valid(fifo_out_valid[b]),
        .out_ready(fifo_out_ready[b]),
        .out_data (fifo_out_data[b]),
        .count    ()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign xbar_read = send_read[b];
    assign write = fifo_out_valid[b] && !xbar_read;
    assign walker_read = flush_read[b] && !xbar_read && !fifo_out_valid[b];
    assign fifo_out_ready[b] = write;
    assign flush_read_grant[b] = walker_read;

    assign bank_req[b] = xbar_read || write || walker_read;
    assign bank_we[b] = write;
    assign bank_addr[b] = xbar_read ? send_addr[b] :
        (write ? fifo_out_data[b][FIFO_W-1-:VOQ_CELL_W] : flush_read_addr);
    assign bank_wdata[b] = fifo_out_data[b][BANK_W-1:0];

    always_ff @(posedge clk) begin
      if (!rst_n) walker_pipe_q[b] <= '0;
      else walker_pipe_q[b] <= {walker_pipe_q[b][0], walker_read};
    end

    assign flush_read_back[b] = bank_rvalid[b] && walker_pipe_q[b][1];

    logic [VOQ_CELL_W-1:0] scrub_addr;
    logic [VOQ_CELL_W-1:0] bank_read_addr;

    wk_ecc_ram #(
        .WORDS (VOQ_CELLS),
        .DATA_W(BANK_W)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (bank_req[b]),
        .we        (bank_we[b]),
        .addr      (bank_addr[b]),
        .wdata     (bank_wdata[b]),
        .rvalid    (bank_rvalid[b]),
        .rdata     (bank_rdata[b]),
        .rd_sbe    (bank_sbe[b]),
        .rd_dbe    (bank_dbe[b]),
        .rd_addr   (bank_read_addr),
        .scrub_req (scrub[b].req),
        .scrub_ack (scrub[b].ack),
        .scrub_addr(scrub_addr),
        .scrub_sbe (scrub[b].sbe),
        .scrub_dbe (scrub[b].dbe),
        .init_done (scrub[b].init_done)
    );

    assign scrub[b].addr = scrub_addr;
    assign scrub[b].rd_sbe = bank_rvalid[b] && bank_sbe[b];
    assign scrub[b].rd_dbe = bank_rvalid[b] && bank_dbe[b];
    assign scrub[b].rd_addr = bank_read_addr;
  end

  // completion boundary of each egress, 128 bytes at output 8 where nothing is cut
  for (genvar j = 0; j < NUM_ROOT_PORTS; j++) begin : g_rcb
    assign rcb_128[j] = route[j].rcb_128;
  end
  assign rcb_128[HOST_PORT] = 1'b1;

  // the completions that this input makes go back through its own port
  if (INPUT < NUM_ROOT_PORTS) begin : g_ido_port
    assign ido_cpl_en = route[INPUT%NUM_ROOT_PORTS].ido_cpl_en;
  end else begin : g_ido_host
    assign ido_cpl_en = 1'b0;
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_mps
    assign mps[j] = credit[j].mps;
  end

  // Queued tlps per class, for the count a reinitialization discards. Units
  // that left are taken off a cycle late, which keeps the grant decode off
  // these counters. The flush takes one cell at a time from registers.
  assign walk_tlps = head_unit[flush_sq].tlps;
  assign walk_done = flush_take && flush_kind == TAKE_DISCARD && head_left[flush_sq] == CELLS_W'(1);
  assign moved = flush_take && flush_kind == TAKE_MOVE && head_left[flush_sq] == CELLS_W'(1);

  // a tlp that had begun to cross is counted by output p, which drops its partial copy
  assign walk_count = walk_done && !head_sent[flush_sq];

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) left_q <= 1'b0;
    else left_q <= done_valid;
    left_cls_q  <= 2'(take_sq % SQ_W'(NUM_CLASSES));
    left_tlps_q <= done_tlps;
  end

  always_comb begin
    stored_next = stored_q;
    if (stored) stored_next[stored_cls] = stored_next[stored_cls] + 1'b1;
    if (left_q) stored_next[left_cls_q] = stored_next[left_cls_q] - TOTAL_W'(left_tlps_q);
    if (moved) begin
      stored_next[CLS_NP]  = stored_next[CLS_NP] - TOTAL_W'(walk_tlps);
      stored_next[CLS_CPL] = stored_next[CLS_CPL] + TOTAL_W'(walk_tlps);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) stored_q <= '0;
    else stored_q <= stored_next;
  end

  // Discards are counted per blocked port and class and reported one per
  // cycle. Requests turned into completions count as non-posted discards.
  always_comb begin
    logic [PORT_W-1:0] walk_port;

    walk_port = ord.clear_voq;
    discard_next = discard_q;
    report = 1'b0;
    report_port = '0;
    report_kind = DISCARD_POSTED;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!report && discard_q[p][c] != '0) begin
          report = 1'b1;
          report_port = PORT_W'(p);
          report_kind = wk_discard_e'(c);
          discard_next[p][c] = discard_q[p][c] - 1'b1;
        end
      end
    end

    if (!report && host_lost_q != '0) begin
      report_port = PORT_W'(HOST_PORT);
      report_kind = DISCARD_UNCORR;
    end
    report = report || host_lost_q != '0;

    if (walk_count && walk_port < PORT_W'(NUM_ROOT_PORTS)) begin
      discard_next[walk_port][flush_sq%SQ_W'(NUM_CLASSES)] += TOTAL_W'(walk_tlps);
    end
    if (moved && walk_port < PORT_W'(NUM_ROOT_PORTS)) begin
      discard_next[walk_port][CLS_NP] += TOTAL_W'(walk_tlps);
    end
    if (divert_valid && divert_port < PORT_W'(NUM_ROOT_PORTS)) begin
      discard_next[divert_port][divert_cls] += 1'b1;
    end
    if (late_commit_q && INPUT < NUM_ROOT_PORTS) begin
      discard_next[INPUT%NUM_ROOT_PORTS][late_cls_q] += 1'b1;
    end
  end

  // A tlp whose first cell has crossed is counted by the output that drops
  // its partial copy, so a reinitialization leaves it out. One that commits
  // in the reinitialization cycle is counted a cycle later, which keeps the
  // commit decision off the path into the discard counters.
  logic [NUM_CLASSES-1:0][TOTAL_W-1:0] held_whole;

  always_ff @(posedge clk) begin
    if (!rst_n) late_commit_q <= 1'b0;
    else late_commit_q <= reinit && stored;
    late_cls_q <= stored_cls;
  end

  always_comb begin
    held_whole = stored_q;
    if (left_q) held_whole[left_cls_q] = held_whole[left_cls_q] - TOTAL_W'(left_tlps_q);
    for (int s = 0; s < NUM_SQ; s++) begin
      if (head_valid[s] && head_sent[s]) begin
        held_whole[s%NUM_CLASSES] = held_whole[s%NUM_CLASSES] - TOTAL_W'(head_unit[s].tlps);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else if (reinit) begin
      discard_q <= '0;
      if (INPUT < NUM_ROOT_PORTS) discard_q[INPUT%NUM_ROOT_PORTS] <= held_whole;
    end else begin
      discard_q <= discard_next;
    end
  end

  // Posted writes and completions lost when input 8 reinitializes are
  // counted, each piece of a split tlp as one, and its requests end at the tracker.
  always_ff @(posedge clk) begin
    if (!rst_n) host_lost_q <= '0;
    else if (INPUT == HOST_PORT && reinit) host_lost_q <= stored_next[CLS_P] + stored_next[CLS_CPL];
    else if (report && report_port == PORT_W'(HOST_PORT)) host_lost_q <= host_lost_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) discard.valid <= 1'b0;
    else discard.valid <= report;
    discard.port <= report_port;
    discard.kind <= report_kind;
  end

  // Returns pile up per class and leave one class per cycle, round robin. Units
  // that left join a cycle after their take, which is as late as the grant allows.
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) done_ret_q <= 1'b0;
    else done_ret_q <= done_valid;
    done_cls_q  <= done_cls;
    done_hdr_q  <= done_hdr;
    done_data_q <= done_data;
  end

  always_comb begin
    logic [2:0] c;

    ret_found = 1'b0;
    ret_pick  = ret_ptr_q;
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      c = 3'(ret_ptr_q) + 3'(k);
      if (c >= 3'(NUM_CLASSES)) c = c - 3'(NUM_CLASSES);
      if (acc_hdr_q[c[1:0]] != '0 || acc_data_q[c[1:0]] != '0) begin
        ret_found = 1'b1;
        ret_pick  = c[1:0];
      end
    end

    acc_hdr_next  = acc_hdr_q;
    acc_data_next = acc_data_q;
    if (ret_found) begin
      acc_hdr_next[ret_pick] -= ACC_HDR_W'(credit_ret_hdr(acc_hdr_q[ret_pick]));
      acc_data_next[ret_pick] -= ACC_DATA_W'(credit_ret_data(acc_data_q[ret_pick]));
    end
    if (done_ret_q) begin
      acc_hdr_next[done_cls_q] += ACC_HDR_W'(done_hdr_q);
      acc_data_next[done_cls_q] += ACC_DATA_W'(done_data_q);
    end
    if (drop_valid) begin
      acc_hdr_next[drop_cls] += 1'b1;
      acc_data_next[drop_cls] += ACC_DATA_W'(drop_data);
    end
    if (reinit) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        acc_hdr_next[k] += purge_hdr[k];
        acc_data_next[k] += purge_data[k];
      end
    end
  end

  // A root port's ingress resets its own ledger when the input reinitializes,
  // while the host bridge keeps its ledger and gets everything back.
  always_ff @(posedge clk) begin
    if (!rst_n || (reinit && INPUT != HOST_PORT)) begin
      acc_hdr_q        <= '0;
      acc_data_q       <= '0;
      ret_ptr_q        <= '0;
      credit_ret.valid <= 1'b0;
    end else begin
      acc_hdr_q        <= acc_hdr_next;
      acc_data_q       <= acc_data_next;
      credit_ret.valid <= ret_found;
      if (ret_found) ret_ptr_q <= (ret_pick == 2'(NUM_CLASSES - 1)) ? '0 : ret_pick + 1'b1;
    end
    credit_ret.cls  <= wk_class_e'(ret_pick);
    credit_ret.hdr  <= credit_ret_hdr(acc_hdr_q[ret_pick]);
    credit_ret.data <= credit_ret_data(acc_data_q[ret_pick]);
  end

  function automatic logic [HDR_CREDIT_W-1:0] credit_ret_hdr(input logic [ACC_HDR_W-1:0] value);
    return (value > ACC_HDR_W'(2 ** HDR_CREDIT_W - 1)) ? '1 : HDR_CREDIT_W'(value);
  endfunction

  function automatic logic [DATA_CREDIT_W-1:0] credit_ret_data(input logic [ACC_DATA_W-1:0] value);
    return (value > ACC_DATA_W'(2 ** DATA_CREDIT_W - 1)) ? '1 : DATA_CREDIT_W'(value);
  endfunction

  // uncorrectable errors on any functional read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse <= '0;
    end else begin
      err.event_pulse <= '0;
      err.event_pulse[ERR_UNCORR_INTERNAL] <= (|(bank_rvalid & bank_dbe)) || link_dbe || desc_dbe ||
          free_dbe || second_unoffered;
    end
  end

  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;

endmodule
