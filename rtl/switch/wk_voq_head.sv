module wk_voq_head
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int UNITS_W = VOQ_CELL_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic reinit,

    // tail side
    input logic                      append_valid,
    input logic     [      SQ_W-1:0] append_sq,
    input wk_unit_t                  append_unit,
    input logic                      pack_valid,
    input logic     [      SQ_W-1:0] pack_sq,
    input wk_unit_t                  pack_unit,
    input wk_unit_t [    NUM_SQ-1:0] tail,
    input logic                      desc_write,
    input logic     [VOQ_CELL_W-1:0] desc_addr,
    input wk_unit_t                  desc_data,

    // one cell or two leave a head unit, the second either its own next
    // cell or the first cell of the unit behind it (take_next)
    input  logic                  take_valid,
    input  logic     [NUM_SQ-1:0] take_hit,
    input  logic                  take_two,
    input  logic                  take_next,
    input  logic     [  SQ_W-1:0] take_sq,
    input  wk_take_e              take_kind,
    input  wk_mps_e               take_split,
    output logic     [NUM_SQ-1:0] completing,
    output logic     [NUM_SQ-1:0] completing_next,

    // head units
    output logic     [    NUM_SQ-1:0]                 head_valid,
    output wk_unit_t [    NUM_SQ-1:0]                 head_unit,
    output logic     [    NUM_SQ-1:0][VOQ_CELL_W-1:0] head_cur,
    output logic     [    NUM_SQ-1:0][   CELLS_W-1:0] head_left,
    output logic     [    NUM_SQ-1:0]                 head_started,
    output logic     [    NUM_SQ-1:0]                 head_sent,
    output wk_mps_e  [    NUM_SQ-1:0]                 head_split,
    output logic     [    NUM_SQ-1:0]                 head_corrupt,
    output logic     [    NUM_SQ-1:0]                 head_busy,
    output logic                                      link_busy,
    output logic     [VOQ_CELL_W-1:0]                 second_cell,
    output logic                                      second_dbe,
    output logic     [    NUM_SQ-1:0][   UNITS_W-1:0] unit_count,
    output logic     [ NUM_PORTS-1:0][  WEIGHT_W-1:0] cells,

    // unit behind a head with one cell left
    output logic     [NUM_SQ-1:0] next_valid,
    output wk_unit_t [NUM_SQ-1:0] next_unit,

    // ordering engine, shown only the tlps already crossing while hold is set
    input  logic                                                  hold,
    input  wk_class_e [NUM_PORTS-1:0]                             sel_cls,
    output wk_head_t  [   NUM_SQ-1:0]                             summary,
    output wk_head_t  [   NUM_SQ-1:0]                             next_summary,
    output logic      [   NUM_SQ-1:0]                             head_new,
    output logic                                                  posted_out,
    output logic      [   PORT_W-1:0]                             posted_out_voq,
    output logic      [          1:0][    TLPS_W-1:0]             posted_out_tlps,
    output logic      [          1:0][CELL_BEATS-1:0][HASH_W-1:0] posted_out_hash,

    // units that left or were discarded, two of one sub-queue at most
    output logic                      done_valid,
    output wk_class_e                 done_cls,
    output logic      [     TLPS_W:0] done_tlps,
    output logic      [     TLPS_W:0] done_hdr,
    output logic      [NEED_DATA_W:0] done_data,

    // next-cell links written by the ingress side
    input  logic                  link_req,
    input  logic [VOQ_CELL_W-1:0] link_addr,
    input  logic [VOQ_CELL_W-1:0] link_data,
    output logic                  link_ack,

    output logic           link_dbe,
    output logic           desc_dbe,
           wk_scrub_if.ram scrub_link,
           wk_scrub_if.ram scrub_desc
);

  localparam int VOQ_W = PORT_W;

  logic      [   NUM_SQ-1:0]                 valid_q;
  wk_unit_t  [   NUM_SQ-1:0]                 unit_q;
  logic      [   NUM_SQ-1:0][VOQ_CELL_W-1:0] cur_q;
  logic      [   NUM_SQ-1:0][   CELLS_W-1:0] left_q;
  logic      [   NUM_SQ-1:0]                 started_q;
  logic      [   NUM_SQ-1:0]                 sent_q;
  wk_mps_e   [   NUM_SQ-1:0]                 split_q;
  logic      [   NUM_SQ-1:0]                 corrupt_q;
  logic      [   NUM_SQ-1:0]                 link_wait_q;
  logic      [   NUM_SQ-1:0]                 load_wait_q;
  logic      [   NUM_SQ-1:0]                 load_sent_q;
  logic      [   NUM_SQ-1:0][VOQ_CELL_W-1:0] load_addr_q;
  logic      [   NUM_SQ-1:0][   UNITS_W-1:0] units_q;
  logic      [NUM_PORTS-1:0][  WEIGHT_W-1:0] cells_q;
  logic      [   NUM_SQ-1:0]                 new_q;

  // successor of each voq's selected head
  logic      [NUM_PORTS-1:0]                 succ_valid_q;
  wk_class_e [NUM_PORTS-1:0]                 succ_cls_q;
  wk_unit_t  [NUM_PORTS-1:0]                 succ_q;
  logic      [NUM_PORTS-1:0]                 succ_corrupt_q;
  logic      [    VOQ_W-1:0]                 prefetch_ptr_q;

  // link reads in flight, each returns the next cell of the head's current cell
  // or, for a two-cell take, of its second cell
  typedef enum logic [1:0] {
    LINK_CUR    = 2'd0,
    LINK_CHAIN  = 2'd1,
    LINK_SECOND = 2'd2
  } wk_link_e;

  logic                                 link_read;
  logic     [VOQ_CELL_W-1:0]            link_read_addr;
  logic     [      SQ_W-1:0]            link_read_sq;
  wk_link_e                             link_read_kind;
  logic     [           1:0]            link_pipe_q;
  logic     [           1:0][ SQ_W-1:0] link_pipe_sq_q;
  wk_link_e [           1:0]            link_pipe_kind_q;
  logic                                 link_back;
  logic                                 cur_back;
  logic     [    NUM_SQ-1:0]            cur_back_here;
  logic     [           1:0]            desc_pipe_q;
  logic     [           1:0]            desc_pipe_load_q;
  logic     [           1:0][ SQ_W-1:0] desc_pipe_sq_q;
  logic     [           1:0][VOQ_W-1:0] desc_pipe_voq_q;
  logic                                 prefetch_cancel_q;
  logic     [      SQ_W-1:0]            prefetch_sq_q;

  // memory ports
  logic                                 link_ram_req;
  logic                                 link_ram_we;
  logic     [VOQ_CELL_W-1:0]            link_ram_addr;
  logic     [    LINK_W-1:0]            link_ram_wdata;
  logic                                 link_ram_rvalid;
  // verilator lint_off UNUSEDSIGNAL
  // memory words are wider than a link or a unit
  logic     [    LINK_W-1:0]            link_ram_rdata;
  logic     [    DESC_W-1:0]            desc_ram_rdata;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 link_ram_sbe;
  logic                                 link_ram_dbe;
  logic                                 desc_ram_req;
  logic                                 desc_ram_we;
  logic     [VOQ_CELL_W-1:0]            desc_ram_addr;
  logic     [    DESC_W-1:0]            desc_ram_wdata;
  logic                                 desc_ram_rvalid;
  logic                                 desc_ram_sbe;
  logic                                 desc_ram_dbe;
  logic     [VOQ_CELL_W-1:0]            link_scrub_addr;
  logic     [VOQ_CELL_W-1:0]            link_read_word;
  logic     [VOQ_CELL_W-1:0]            desc_read_word;
  logic     [VOQ_CELL_W-1:0]            desc_scrub_addr;

  // arbitration results
  logic                                 load_issue;
  logic     [      SQ_W-1:0]            load_sq;
  logic                                 prefetch_issue;
  logic     [     VOQ_W-1:0]            prefetch_voq;
  logic     [      SQ_W-1:0]            prefetch_sq;
  logic                                 desc_back;
  wk_unit_t                             desc_back_unit;
  logic                                 take_last;
  logic     [   CELLS_W-1:0]            take_count;
  logic                                 next_last;
  logic     [ NUM_PORTS-1:0]            take_voq;
  logic     [           1:0]            append_ends;

  // the current cell that returns this cycle is used at once, for a grant in the same cycle
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_head
    assign cur_back_here[s] = cur_back && link_pipe_sq_q[1] == SQ_W'(s);
    assign head_cur[s] = cur_back_here[s] ? link_ram_rdata[VOQ_CELL_W-1:0] : cur_q[s];
    assign head_corrupt[s] = corrupt_q[s] || (cur_back_here[s] && link_ram_dbe);
    assign head_busy[s] = (link_wait_q[s] && !cur_back_here[s]) || load_wait_q[s];
  end

  assign head_valid   = valid_q;
  assign head_unit    = unit_q;
  assign head_left    = left_q;
  assign head_started = started_q;
  assign head_sent    = sent_q;
  assign head_split   = split_q;
  assign unit_count   = units_q;
  assign cells        = cells_q;
  assign head_new     = new_q;

  assign take_count   = CELLS_W'(1) + CELLS_W'(take_two && !take_next);

  // A take of two cells ends a head with two left, and one of one cell ends
  // a head with one left, whether or not its second cell starts the unit behind.
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_end
    assign completing[s] = take_hit[s] &&
        (left_q[s] == CELLS_W'(1) || (left_q[s] == CELLS_W'(2) && take_two));
    assign completing_next[s] = take_hit[s] && take_next && next_unit[s].cells == CELLS_W'(1);
  end

  assign take_last = |completing;
  assign next_last = |completing_next;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_take_voq
    assign take_voq[j] = |take_hit[j*NUM_CLASSES+:NUM_CLASSES];
  end

  // The unit behind the head is the tail, or the successor register when it
  // holds this class. A successor read with a double-bit error is not offered.
  // A one-cell unit behind is offered only while the unit after it is the
  // tail or nothing, so that a grant ending both units finds the new head in
  // registers. The head is loaded from the descriptor memory only when appends
  // between the offer and the grant deepened the queue.
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_next
    localparam int J = s / NUM_CLASSES;
    localparam wk_class_e C = wk_class_e'(s % NUM_CLASSES);

    logic from_tail;
    logic from_succ;
    logic offer;

    assign from_tail = units_q[s] == UNITS_W'(2);
    assign from_succ = units_q[s] > UNITS_W'(2) && succ_valid_q[J] && succ_cls_q[J] == C &&
        !succ_corrupt_q[J];
    assign next_valid[s] = valid_q[s] && left_q[s] == CELLS_W'(1) && (from_tail || from_succ);
    assign next_unit[s] = from_tail ? tail[s] : succ_q[J];
    assign offer = next_valid[s] &&
        (next_unit[s].cells != CELLS_W'(1) || units_q[s] <= UNITS_W'(3));

    assign next_summary[s] = '{
            valid: offer && !hold,
            cont: 1'b0,
            pair: next_unit[s].cells > CELLS_W'(1),
            stamp: next_unit[s].tag.stamp,
            arrival: next_unit[s].arrival,
            relax: next_unit[s].relax,
            ido: next_unit[s].ido,
            hash: next_unit[s].hash,
            need_hdr: next_unit[s].need_hdr,
            need_data: next_unit[s].need_data,
            short_rcb: next_unit[s].short_rcb
        };
  end

  // summary for head selection
  for (genvar s = 0; s < NUM_SQ; s++) begin : g_summary
    assign summary[s] = '{
            valid: valid_q[s] && (started_q[s] || !hold),
            cont: started_q[s],
            pair: left_q[s] > CELLS_W'(1),
            stamp: unit_q[s].tag.stamp,
            arrival: unit_q[s].arrival,
            relax: unit_q[s].relax,
            ido: unit_q[s].ido,
            hash: unit_q[s].hash,
            need_hdr: unit_q[s].need_hdr,
            need_data: unit_q[s].need_data,
            short_rcb: unit_q[s].short_rcb
        };
  end

  // unit leaving and accounting
  assign done_valid = take_valid && take_last && take_kind != TAKE_MOVE;
  assign done_cls = unit_q[take_sq].ret_cls;
  assign done_tlps = (TLPS_W + 1)'(unit_q[take_sq].tlps) +
      (TLPS_W + 1)'(next_last ? next_unit[take_sq].tlps : '0);
  assign done_hdr = (TLPS_W + 1)'(unit_q[take_sq].ret_hdr) +
      (TLPS_W + 1)'(next_last ? next_unit[take_sq].ret_hdr : '0);
  assign done_data = (NEED_DATA_W + 1)'(unit_q[take_sq].ret_data) +
      (NEED_DATA_W + 1)'(next_last ? next_unit[take_sq].ret_data : '0);

  assign posted_out = take_valid && take_last && take_kind == TAKE_SEND &&
      take_sq % SQ_W'(NUM_CLASSES) == SQ_W'(CLS_P);
  assign posted_out_voq = PORT_W'(take_sq / SQ_W'(NUM_CLASSES));
  assign posted_out_tlps[0] = unit_q[take_sq].tlps;
  assign posted_out_tlps[1] = next_last ? next_unit[take_sq].tlps : '0;
  assign posted_out_hash[0] = unit_q[take_sq].tag.posted_hash;
  assign posted_out_hash[1] = next_unit[take_sq].tag.posted_hash;

  // head registers
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      valid_q      <= '0;
      started_q    <= '0;
      sent_q       <= '0;
      corrupt_q    <= '0;
      link_wait_q  <= '0;
      load_wait_q  <= '0;
      load_sent_q  <= '0;
      units_q      <= '0;
      cells_q      <= '0;
      new_q        <= '0;
      succ_valid_q <= '0;
    end else begin
      new_q <= '0;

      // cell counts seen by the scheduler
      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [WEIGHT_W-1:0] count;
        count = cells_q[j];
        if (append_valid && append_sq / SQ_W'(NUM_CLASSES) == SQ_W'(j)) begin
          count = count + WEIGHT_W'(append_unit.cells);
        end
        if (take_voq[j]) begin
          count = count - WEIGHT_W'(1) - WEIGHT_W'(take_two);
        end
        cells_q[j] <= count;
      end

      for (int s = 0; s < NUM_SQ; s++) begin
        logic                    take_here;
        logic                    end_here;
        logic                    next_here;
        logic                    next_end_here;
        logic                    append_here;
        logic      [UNITS_W-1:0] remaining;
        int                      j;
        wk_class_e               cls;

        j = s / NUM_CLASSES;
        cls = wk_class_e'(s % NUM_CLASSES);
        take_here = take_hit[s];
        end_here = completing[s];
        next_here = take_here && take_next;
        next_end_here = completing_next[s];
        append_here = append_valid && append_sq == SQ_W'(s);
        remaining = units_q[s] - UNITS_W'(end_here) - UNITS_W'(next_end_here);
        units_q[s] <= remaining + UNITS_W'(append_here);

        // next cell of a long tlp, which a take in the same cycle reads on from
        if (cur_back_here[s] && link_wait_q[s]) begin
          cur_q[s] <= link_ram_rdata[VOQ_CELL_W-1:0];
          link_wait_q[s] <= 1'b0;
          if (link_ram_dbe) corrupt_q[s] <= 1'b1;
        end
        if (link_back && link_pipe_kind_q[1] == LINK_CHAIN && link_pipe_sq_q[1] == SQ_W'(s) &&
            link_ram_dbe) begin
          corrupt_q[s] <= 1'b1;
        end

        // cells of the head leave
        if (take_here) begin
          left_q[s] <= left_q[s] - take_count;
          started_q[s] <= 1'b1;
          if (take_kind == TAKE_SEND) sent_q[s] <= 1'b1;
          if (!started_q[s]) split_q[s] <= take_split;
          if (!end_here) link_wait_q[s] <= 1'b1;
        end

        // next head unit, the one behind when it crossed its first cell and goes on
        if (next_here && !next_end_here) begin
          new_q[s] <= 1'b1;
          valid_q[s] <= 1'b1;
          unit_q[s] <= next_unit[s];
          left_q[s] <= next_unit[s].cells - CELLS_W'(1);
          started_q[s] <= 1'b1;
          sent_q[s] <= 1'b1;
          split_q[s] <= take_split;
          corrupt_q[s] <= 1'b0;
          link_wait_q[s] <= 1'b1;
        end else if (end_here || (append_here && units_q[s] == '0)) begin
          new_q[s] <= 1'b1;
          started_q[s] <= 1'b0;
          sent_q[s] <= 1'b0;
          corrupt_q[s] <= 1'b0;
          link_wait_q[s] <= 1'b0;
          if (remaining == '0) begin
            valid_q[s] <= append_here;
            unit_q[s]  <= append_unit;
            cur_q[s]   <= append_unit.first;
            left_q[s]  <= append_unit.cells;
          end else if (remaining == UNITS_W'(1)) begin
            valid_q[s] <= 1'b1;
            unit_q[s]  <= (pack_valid && pack_sq == SQ_W'(s)) ? pack_unit : tail[s];
            cur_q[s]   <= tail[s].first;
            left_q[s]  <= tail[s].cells;
          end else if (succ_valid_q[j] && succ_cls_q[j] == cls && !next_end_here) begin
            valid_q[s] <= 1'b1;
            unit_q[s] <= succ_q[j];
            cur_q[s] <= succ_q[j].first;
            left_q[s] <= succ_q[j].cells;
            corrupt_q[s] <= succ_corrupt_q[j];
          end else begin
            valid_q[s] <= 1'b0;
            load_wait_q[s] <= 1'b1;
            load_sent_q[s] <= 1'b0;
            load_addr_q[s] <= next_end_here ? next_unit[s].last : unit_q[s].last;
          end
        end else if (pack_valid && pack_sq == SQ_W'(s) && units_q[s] == UNITS_W'(1)) begin
          unit_q[s] <= pack_unit;
        end

        // head unit read back from the descriptor memory
        if (load_issue && load_sq == SQ_W'(s)) load_sent_q[s] <= 1'b1;
        if (desc_back && desc_pipe_load_q[1] && desc_pipe_sq_q[1] == SQ_W'(s) &&
            load_wait_q[s]) begin
          new_q[s] <= 1'b1;
          valid_q[s] <= 1'b1;
          unit_q[s] <= desc_back_unit;
          cur_q[s] <= desc_back_unit.first;
          left_q[s] <= (desc_back_unit.cells == '0) ? CELLS_W'(1) : desc_back_unit.cells;
          corrupt_q[s] <= desc_ram_dbe;
          load_wait_q[s] <= 1'b0;
        end
      end

      // successors
      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [SQ_W-1:0] s;
        logic            keep;
        s = sq_index(PORT_W'(j), succ_cls_q[j]);
        keep = succ_valid_q[j] && succ_cls_q[j] == sel_cls[j];
        if (completing[s]) succ_valid_q[j] <= 1'b0;
        if (desc_back && !desc_pipe_load_q[1] && desc_pipe_voq_q[1] == VOQ_W'(j) &&
            !prefetch_cancel_q && !completing[prefetch_sq_q] && !keep) begin
          succ_valid_q[j] <= 1'b1;
          succ_cls_q[j] <= wk_class_e'(desc_pipe_sq_q[1] % SQ_W'(NUM_CLASSES));
          succ_q[j] <= desc_back_unit;
          succ_corrupt_q[j] <= desc_ram_dbe;
        end

        // An append behind a head and one unit keeps that unit as the
        // successor, because an offered second cell must still be there at
        // the grant and its descriptor is not readable yet.
        if (append_valid && append_sq / SQ_W'(NUM_CLASSES) == SQ_W'(j) &&
            append_sq % SQ_W'(NUM_CLASSES) == SQ_W'(sel_cls[j]) &&
            units_q[append_sq] - UNITS_W'(append_ends) == UNITS_W'(2)) begin
          succ_valid_q[j] <= 1'b1;
          succ_cls_q[j] <= sel_cls[j];
          succ_q[j] <= tail[append_sq];
          succ_corrupt_q[j] <= 1'b0;
        end
      end
    end
  end

  // units of the append's sub-queue that end in this cycle
  always_comb begin
    append_ends = 2'(completing[append_sq]) + 2'(completing_next[append_sq]);
  end

  // descriptor reads, head loads before one successor prefetch at a time
  always_comb begin
    logic [NUM_PORTS-1:0] want;

    load_issue = 1'b0;
    load_sq = '0;
    for (int s = NUM_SQ - 1; s >= 0; s--) begin
      if (load_wait_q[s] && !load_sent_q[s]) begin
        load_issue = 1'b1;
        load_sq = SQ_W'(s);
      end
    end
    load_issue = load_issue && !desc_write;

    for (int j = 0; j < NUM_PORTS; j++) begin
      logic [SQ_W-1:0] s;
      s = sq_index(PORT_W'(j), sel_cls[j]);
      want[j] = units_q[s] >= UNITS_W'(3) && valid_q[s] &&
          !(succ_valid_q[j] && succ_cls_q[j] == sel_cls[j]);
    end

    prefetch_voq = prefetch_ptr_q;
    for (int k = NUM_PORTS - 1; k >= 0; k--) begin
      logic [VOQ_W:0] j;
      j = (VOQ_W + 1)'(prefetch_ptr_q) + (VOQ_W + 1)'(k);
      if (j >= (VOQ_W + 1)'(NUM_PORTS)) j = j - (VOQ_W + 1)'(NUM_PORTS);
      if (want[j[VOQ_W-1:0]]) prefetch_voq = j[VOQ_W-1:0];
    end
    prefetch_sq = sq_index(prefetch_voq, sel_cls[prefetch_voq]);
    prefetch_issue = want[prefetch_voq] && !desc_write && !load_issue && desc_pipe_q == '0 &&
        !take_hit[prefetch_sq];
  end

  assign desc_ram_req = desc_write || load_issue || prefetch_issue;
  assign desc_ram_we = desc_write;
  assign desc_ram_addr = desc_write ? desc_addr :
      (load_issue ? load_addr_q[load_sq] : unit_q[prefetch_sq].last);
  assign desc_ram_wdata = DESC_W'(desc_data);
  assign desc_back = desc_ram_rvalid && desc_pipe_q[1];
  assign desc_back_unit = wk_unit_t'(desc_ram_rdata[UNIT_W-1:0]);
  assign desc_dbe = desc_back && desc_ram_dbe;

  // A prefetch is dropped when its head unit changes before the word is
  // back, since the word would then describe the new head itself.
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      desc_pipe_q <= '0;
      prefetch_ptr_q <= '0;
      prefetch_cancel_q <= 1'b0;
    end else begin
      desc_pipe_q <= {desc_pipe_q[0], load_issue || prefetch_issue};
      if (prefetch_issue) begin
        prefetch_ptr_q <= (prefetch_voq == VOQ_W'(NUM_PORTS - 1)) ? '0 : prefetch_voq + 1'b1;
        prefetch_cancel_q <= completing[prefetch_sq];
      end else if (completing[prefetch_sq_q]) begin
        prefetch_cancel_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_issue) prefetch_sq_q <= prefetch_sq;
    desc_pipe_load_q[0] <= load_issue;
    desc_pipe_sq_q[0]   <= load_issue ? load_sq : prefetch_sq;
    desc_pipe_voq_q[0]  <= prefetch_voq;
    desc_pipe_load_q[1] <= desc_pipe_load_q[0];
    desc_pipe_sq_q[1]   <= desc_pipe_sq_q[0];
    desc_pipe_voq_q[1]  <= desc_pipe_voq_q[0];
  end

  // A take reads the link of its current cell in the take cycle. A two-cell
  // take that does not end its unit reads the link of its second cell when
  // that returns, two cycles later, and the flush is held off in that cycle.
  // A take whose second cell starts the unit behind reads that cell's link
  // instead, unless the unit has one cell. Chain writes use the other cycles.
  assign link_back = link_ram_rvalid && link_pipe_q[1];
  assign cur_back  = link_back && link_pipe_kind_q[1] == LINK_CUR;
  assign link_busy = link_back && link_pipe_kind_q[1] == LINK_CHAIN;

  always_comb begin
    link_read      = 1'b0;
    link_read_addr = take_next ? next_unit[take_sq].first : head_cur[take_sq];
    link_read_sq   = take_sq;
    link_read_kind = (take_two && !take_next) ? (take_last ? LINK_SECOND : LINK_CHAIN) : LINK_CUR;
    if (link_busy) begin
      link_read      = 1'b1;
      link_read_addr = link_ram_rdata[VOQ_CELL_W-1:0];
      link_read_sq   = link_pipe_sq_q[1];
      link_read_kind = LINK_CUR;
    end else if (take_valid && (take_next ? !next_last : (take_two || !take_last))) begin
      link_read = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      link_pipe_q <= '0;
    end else begin
      link_pipe_q <= {link_pipe_q[0], link_read};
    end
    link_pipe_sq_q   <= {link_pipe_sq_q[0], link_read_sq};
    link_pipe_kind_q <= {link_pipe_kind_q[0], link_read_kind};
  end

  assign second_cell = link_ram_rdata[VOQ_CELL_W-1:0];
  assign second_dbe = link_back && link_pipe_kind_q[1] != LINK_CUR && link_ram_dbe;

  assign link_ack = link_req && !link_read;
  assign link_ram_req = link_read || link_req;
  assign link_ram_we = !link_read;
  assign link_ram_addr = link_read ? link_read_addr : link_addr;
  assign link_ram_wdata = LINK_W'(link_data);
  assign link_dbe = link_ram_rvalid && link_ram_dbe;

  wk_ecc_ram #(
      .WORDS (VOQ_CELLS),
      .DATA_W(LINK_W)
  ) u_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (link_ram_req),
      .we        (link_ram_we),
      .addr      (link_ram_addr),
      .wdata     (link_ram_wdata),
      .rvalid    (link_ram_rvalid),
      .rdata     (link_ram_rdata),
      .rd_sbe    (link_ram_sbe),
      .rd_dbe    (link_ram_dbe),
      .rd_addr   (link_read_word),
      .scrub_req (scrub_link.req),
      .scrub_ack (scrub_link.ack),
      .scrub_addr(link_scrub_addr),
      .scrub_sbe (scrub_link.sbe),
      .scrub_dbe (scrub_link.dbe),
      .init_done (scrub_link.init_done)
  );

  assign scrub_link.addr = link_scrub_addr;
  assign scrub_link.rd_sbe = link_ram_rvalid && link_ram_sbe;
  assign scrub_link.rd_dbe = link_ram_rvalid && link_ram_dbe;
  assign scrub_link.rd_addr = link_read_word;

  wk_ecc_ram #(
      .WORDS (VOQ_CELLS),
      .DATA_W(DESC_W)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (desc_ram_req),
      .we        (desc_ram_we),
      .addr      (desc_ram_addr),
      .wdata     (desc_ram_wdata),
      .rvalid    (desc_ram_rvalid),
      .rdata     (desc_ram_rdata),
      .rd_sbe    (desc_ram_sbe),
      .rd_dbe    (desc_ram_dbe),
      .rd_addr   (desc_read_word),
      .scrub_req (scrub_desc.req),
      .scrub_ack (scrub_desc.ack),
      .scrub_addr(desc_scrub_addr),
      .scrub_sbe (scrub_desc.sbe),
      .scrub_dbe (scrub_desc.dbe),
      .init_done (scrub_desc.init_done)
  );

  assign scrub_desc.addr = desc_scrub_addr;
  assign scrub_desc.rd_sbe = desc_ram_rvalid && desc_ram_sbe;
  assign scrub_desc.rd_dbe = desc_ram_rvalid && desc_ram_dbe;
  assign scrub_desc.rd_addr = desc_read_word;

endmodule
