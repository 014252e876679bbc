module wk_voq_tail
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT   = 0,
    parameter int UNITS_W = VOQ_CELL_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               reinit,
    input logic [PHASE_W-1:0] phase,

    // tlp at its verdict
    input  wk_commit_t                              commit,
    input  logic       [CELL_BEATS-1:0][BEAT_W-1:0] stage,
    input  logic                                    unit_cell_ok,
    input  logic       [VOQ_CELL_W-1:0]             unit_cell,
    output logic                                    unit_cell_take,

    // sub-queue state kept by the head side
    input logic       [   NUM_SQ-1:0][    UNITS_W-1:0] unit_count,
    input logic       [   NUM_SQ-1:0]                  completing,
    input logic       [   NUM_SQ-1:0]                  completing_next,
    input logic       [   NUM_SQ-1:0]                  grant_seal,
    input logic       [NUM_PORTS-1:0][    STAMP_W-1:0] posted_count,
    input logic       [NUM_PORTS-1:0][    STAMP_W-1:0] arrival_count,
    input wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] initial_credit,
    input logic       [NUM_PORTS-1:0]                  flushing,
    input logic                                        ido_cpl_en,

    // converted request moved in by the flush
    input  logic     move_valid,
    input  wk_unit_t move_unit,
    output logic     move_ready,

    // new units and packed tlps
    output logic                  append_valid,
    output logic     [  SQ_W-1:0] append_sq,
    output wk_unit_t              append_unit,
    output logic                  pack_valid,
    output logic     [  SQ_W-1:0] pack_sq,
    output wk_unit_t              pack_unit,
    output wk_unit_t [NUM_SQ-1:0] tail,

    // descriptor of a unit that stopped being the tail
    output logic                      desc_write,
    output logic     [VOQ_CELL_W-1:0] desc_addr,
    output wk_unit_t                  desc_data,

    // bank words of small tlps
    output logic [1:0]                 bank_push,
    output logic [1:0][VOQ_CELL_W-1:0] bank_addr,
    output logic [1:0][    BANK_W-1:0] bank_data,

    // ordering events
    output logic              posted_in,
    output logic [PORT_W-1:0] posted_in_voq,
    output logic [HASH_W-1:0] posted_in_hash,
    output logic              unit_in,
    output logic [PORT_W-1:0] unit_in_voq,

    // accounting
    output logic                        stored,
    output wk_class_e                   stored_cls,
    // tlps toward a blocked port, discarded or turned into completions
    output logic                        divert_valid,
    output logic      [     PORT_W-1:0] divert_port,
    output wk_class_e                   divert_cls,
    output logic                        drop_valid,
    output wk_class_e                   drop_cls,
    output logic      [NEED_DATA_W-1:0] drop_data,

    // completions at their verdict, dropped or queued, for the peer table
    output logic              cpl_drop,
    output logic              cpl_keep,
    output logic [BEAT_W-1:0] cpl_hdr,
    output logic [PORT_W-1:0] cpl_dest
);

  localparam logic [2:0] FULL = 3'd4;

  wk_unit_t     [     NUM_SQ-1:0]                 tail_q;
  logic         [     NUM_SQ-1:0]                 open_q;
  logic         [     NUM_SQ-1:0][           2:0] fill_q;
  logic         [     NUM_SQ-1:0][VOQ_CELL_W-1:0] anchor_q;
  logic                                           merge_valid_q;
  logic         [ VOQ_CELL_W-1:0]                 merge_cell_q;
  logic         [            1:0]                 merge_pos_q;
  logic         [     BEAT_W-1:0]                 merge_beat_q;
  logic                                           desc_write_q;
  logic         [ VOQ_CELL_W-1:0]                 desc_addr_q;
  wk_unit_t                                       desc_data_q;

  // decision
  logic                                           busy;
  logic                                           convert;
  logic                                           own_ur;
  logic         [     PORT_W-1:0]                 dest;
  wk_class_e                                      cls;
  logic         [       SQ_W-1:0]                 sq;
  wk_tlp_need_t                                   need;
  logic         [ CELL_BEATS-1:0][    BEAT_W-1:0] source;
  logic         [            2:0]                 beats;
  logic                                           relax;
  logic                                           ido;
  logic         [     HASH_W-1:0]                 hash;
  wk_class_e                                      ret_cls;
  logic         [NEED_DATA_W-1:0]                 small_data;
  logic         [ CELL_BEATS-1:0]                 pat_valid;
  logic         [ CELL_BEATS-1:0]                 pat_eop;
  logic         [ CELL_BEATS-1:0][           3:0] pat_bytes;
  wk_unit_t                                       old_tail;
  logic         [    UNITS_W-1:0]                 units_here;
  logic                                           sealed;
  logic                                           merge_hit;
  logic         [            2:0]                 start;
  logic                                           pack;
  logic                                           fresh;
  logic                                           no_cell;
  logic         [ VOQ_CELL_W-1:0]                 target;
  wk_unit_t                                       packed_unit;
  wk_unit_t                                       new_unit;
  logic                                           moving;
  logic         [       SQ_W-1:0]                 move_sq;
  wk_unit_t                                       moved_unit;
  logic         [            1:0]                 finish;
  logic         [    UNITS_W-1:0]                 left;

  assign tail = tail_q;

  always_comb begin
    busy = commit.valid && (commit.act == ACT_COMMIT || commit.act == ACT_CONVERT);
    convert = commit.act == ACT_CONVERT;
    // A completion toward this input's own port is the ur completion of a
    // rejected request, which holds that request's non-posted header credit.
    own_ur = INPUT != HOST_PORT && commit.meta.cls == CLS_CPL && commit.meta.dest == PORT_W'(INPUT);
    dest = convert ? PORT_W'(INPUT) : commit.meta.dest;
    cls = convert ? CLS_CPL : commit.meta.cls;
    sq = sq_index(dest, cls);
    need = tlp_need(stage[0]);
    source = stage;
    if (convert) source[0] = ur_completion(stage[0], commit.meta.dest, ido_cpl_en);
    beats = convert ? 3'd1 : commit.beats;
    relax = !convert && cls == CLS_CPL && (commit.meta.ro || commit.meta.relaxed_cpl);
    ido = !convert && cls != CLS_P && commit.meta.ido;
    hash = id_hash(commit.meta.order_id);
    ret_cls = (convert || own_ur) ? CLS_NP : cls;
    small_data = convert ? '0 : need.data[0];
    if (commit.piece) begin
      for (int m = 0; m < NUM_MPS; m++) need.data[m] = commit.need_data;
    end

    pat_valid = convert ? 4'b0001 : commit.beat_valid;
    pat_eop   = convert ? 4'b0001 : commit.beat_eop;
    pat_bytes = commit.beat_bytes;
    if (convert) pat_bytes = {12'h000, UR_BYTES};
  end

  // packing rules against the tail unit of the sub-queue
  always_comb begin
    logic       posted_ok;
    logic       alike;
    logic       credit_ok;
    logic       window_ok;
    wk_credit_t adv;

    old_tail = tail_q[sq];
    units_here = unit_count[sq];
    adv = initial_credit[dest][cls];
    merge_hit = merge_valid_q && merge_cell_q == old_tail.last && fill_q[sq][0] &&
        {1'b0, merge_pos_q} == fill_q[sq] - 3'd1;
    start = (fill_q[sq][0] && !merge_hit) ? fill_q[sq] + 3'd1 : fill_q[sq];

    // No posted tlp may have entered the voq since the first tlp of the cell,
    // and every tlp of a cell shares the first one's relaxation.
    posted_ok = cls == CLS_P || old_tail.tag.stamp == posted_count[dest];
    alike = cls == CLS_P ||
        (old_tail.relax == relax && old_tail.ido == ido && (!ido || old_tail.hash == hash));
    credit_ok = (adv.hdr_inf || HDR_CREDIT_W'(old_tail.need_hdr[0]) < adv.hdr) &&
        (adv.data_inf ||
         DATA_CREDIT_W'(old_tail.need_data[0]) + DATA_CREDIT_W'(small_data) <= adv.data);

    // A cell at the head, or just behind it, takes no tlp after the need it
    // shows the scheduler was sampled, because the grant reserves exactly that
    // need, nor one that a grant may take in this cycle.
    window_ok = units_here > UNITS_W'(2) || phase == 2'd0 || phase == 2'd1;
    sealed = grant_seal[sq];

    pack = busy && !commit.long_tlp && units_here != '0 && !sealed && open_q[sq] && window_ok &&
        posted_ok && alike && old_tail.ret_cls == ret_cls && 4'(start) + 4'(beats) <= 4'(FULL) &&
        credit_ok && !flushing[dest];
    fresh = busy && !pack && (commit.long_tlp || unit_cell_ok);
    no_cell = busy && !pack && !commit.long_tlp && !unit_cell_ok;
    target = pack ? old_tail.last : (commit.long_tlp ? commit.first : unit_cell);
    if (!pack) start = 3'd0;
  end

  assign unit_cell_take = fresh && !commit.long_tlp;

  // unit after packing
  always_comb begin
    packed_unit = old_tail;
    for (int t = 0; t < CELL_BEATS; t++) begin
      logic [1:0] from;
      from = 2'(3'(t) - start);
      if (3'(t) >= start && 3'(t) < start + beats) begin
        packed_unit.beat_valid[t] = pat_valid[from];
        packed_unit.beat_eop[t]   = pat_eop[from];
        packed_unit.beat_bytes[t] = pat_bytes[from];
        packed_unit.beat_sop[t]   = 3'(t) == start;
      end
    end
    packed_unit.tlps = old_tail.tlps + 1'b1;
    packed_unit.ret_hdr = old_tail.ret_hdr + 1'b1;
    for (int m = 0; m < NUM_MPS; m++) begin
      packed_unit.need_hdr[m]  = old_tail.need_hdr[m] + 1'b1;
      packed_unit.need_data[m] = old_tail.need_data[m] + small_data;
    end
    packed_unit.ret_data = old_tail.ret_data + need.charged;
    if (cls == CLS_P) packed_unit.tag.posted_hash[old_tail.tlps[1:0]] = hash;
  end

  // unit of its own
  always_comb begin
    new_unit = '0;
    new_unit.first = target;
    new_unit.last = commit.long_tlp ? commit.last : target;
    new_unit.cells = commit.long_tlp ? commit.cells : CELLS_W'(1);
    new_unit.beat_valid = pat_valid;
    new_unit.beat_sop = (commit.long_tlp && commit.cells != CELLS_W'(1)) ? 4'b0000 : 4'b0001;
    new_unit.beat_eop = pat_eop;
    new_unit.beat_bytes = pat_bytes;
    if (cls == CLS_P) new_unit.tag.posted_hash[0] = hash;
    else new_unit.tag.stamp = posted_count[dest];
    new_unit.arrival = arrival_count[dest];
    new_unit.relax = relax;
    new_unit.ido = ido;
    new_unit.hash = hash;
    for (int m = 0; m < NUM_MPS; m++) begin
      new_unit.need_hdr[m]  = commit.long_tlp ? need.hdr[m] : NEED_HDR_W'(1);
      new_unit.need_data[m] = commit.long_tlp ? need.data[m] : small_data;
    end
    new_unit.short_rcb = commit.long_tlp ? need.short_rcb : '0;
    new_unit.ret_cls = ret_cls;
    new_unit.tlps = TLPS_W'(1);
    new_unit.ret_hdr = TLPS_W'(!commit.piece || commit.ret_hdr);
    new_unit.ret_data = commit.piece ? commit.ret_data : need.charged;
  end

  // converted requests join the completion sub-queue of this input's own voq
  assign move_ready = !busy;
  assign moving = move_valid && !busy;
  assign move_sq = sq_index(PORT_W'(INPUT), CLS_CPL);

  always_comb begin
    moved_unit = move_unit;
    moved_unit.tag.stamp = posted_count[INPUT];
    moved_unit.arrival = arrival_count[INPUT];
  end

  assign append_valid = fresh || moving;
  assign append_sq = moving ? move_sq : sq;
  assign append_unit = moving ? moved_unit : new_unit;
  assign pack_valid = pack;
  assign pack_sq = sq;
  assign pack_unit = packed_unit;

  // tail registers
  always_ff @(posedge clk) begin
    if (append_valid) begin
      tail_q[append_sq] <= append_unit;
      fill_q[append_sq] <= (moving || commit.long_tlp) ? FULL : beats;
      if (unit_count[append_sq] != '0) anchor_q[append_sq] <= tail_q[append_sq].last;
    end else if (pack) begin
      tail_q[sq] <= packed_unit;
      fill_q[sq] <= start + beats;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      open_q <= '0;
    end else if (append_valid) begin
      open_q[append_sq] <= !moving && !commit.long_tlp && beats < FULL;
    end else if (pack) begin
      open_q[sq] <= start + beats < FULL;
    end
  end

  // half-filled bank word for a tlp that starts on an odd beat
  assign finish = 2'(start + beats);

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      merge_valid_q <= 1'b0;
    end else if ((pack || fresh) && !commit.long_tlp) begin
      if (finish[0]) begin
        merge_valid_q <= 1'b1;
        merge_cell_q  <= target;
        merge_pos_q   <= finish - 2'd1;
        merge_beat_q  <= source[beats-3'd1];
      end else if (merge_cell_q == target) begin
        merge_valid_q <= 1'b0;
      end
    end
  end

  // bank words of a small tlp, shifted to its place in the cell
  always_comb begin
    logic [2:0] t;
    logic [1:0] from;

    bank_push = '0;
    bank_addr = {target, target};
    bank_data = '0;
    for (int w = 0; w < 2; w++) begin
      for (int half = 0; half < 2; half++) begin
        t = 3'(2 * w + half);
        from = 2'(t - start);
        if ((pack || fresh) && !commit.long_tlp) begin
          if (t >= start && t < start + beats) begin
            bank_push[w] = 1'b1;
            bank_data[w][half*BEAT_W+:BEAT_W] = source[from];
          end else if (pack && start[0] && t == start - 3'd1) begin
            bank_data[w][half*BEAT_W+:BEAT_W] = merge_beat_q;
          end
        end
      end
    end
  end

  // descriptor of the old tail, unless it is the head
  assign left = unit_count[append_sq] - UNITS_W'(completing[append_sq]) -
      UNITS_W'(completing_next[append_sq]);

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      desc_write_q <= 1'b0;
    end else begin
      desc_write_q <= append_valid && left >= UNITS_W'(2);
    end
    desc_addr_q <= anchor_q[append_sq];
    desc_data_q <= tail_q[append_sq];
  end

  assign desc_write = desc_write_q;
  assign desc_addr = desc_addr_q;
  assign desc_data = desc_data_q;

  // ordering events
  assign posted_in = (pack || fresh) && cls == CLS_P;
  assign posted_in_voq = dest;
  assign posted_in_hash = hash;
  assign unit_in = append_valid;
  assign unit_in_voq = moving ? PORT_W'(INPUT) : dest;

  // accounting
  assign stored = pack || fresh;
  assign stored_cls = cls;
  assign divert_valid = commit.valid && commit.diverted &&
      (commit.act == ACT_DISCARD || commit.act == ACT_CONVERT);
  assign divert_port = commit.meta.dest;
  assign divert_cls = commit.meta.cls;
  assign drop_valid = (commit.valid && commit.act == ACT_DISCARD) || no_cell;
  assign drop_cls = own_ur ? CLS_NP : commit.meta.cls;
  assign drop_data = commit.piece ? commit.ret_data : need.charged;

  // the pieces of a split completion all show the last piece's header
  assign cpl_drop = commit.meta.cls == CLS_CPL &&
      ((commit.valid && commit.act == ACT_DISCARD) || no_cell);
  assign cpl_keep = commit.meta.cls == CLS_CPL && !convert && (pack || fresh);
  assign cpl_hdr = stage[0];
  assign cpl_dest = commit.meta.dest;

endmodule
