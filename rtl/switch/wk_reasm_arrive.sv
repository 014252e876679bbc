module wk_reasm_arrive
  import wk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,
    input logic               reinit,

    // beat 0 on the crossbar output, and every beat one cycle later
    input logic                   cell_start,
    input logic                   beat_cell,
    input logic                   beat_valid,
    input logic    [  BEAT_W-1:0] beat_data,
    input logic                   beat_sop,
    input logic                   beat_eop,
    input logic    [NBYTES_W-1:0] beat_nbytes,
    input wk_mps_e                beat_split,
    input logic                   beat_uerr,
    input logic                   beat_kill,
    input logic    [  PORT_W-1:0] beat_src,

    // the same for the second cell of a grant, on lane 1
    input logic                   second_start,
    input logic                   second_cell,
    input logic                   second_valid,
    input logic    [  BEAT_W-1:0] second_data,
    input logic                   second_sop,
    input logic                   second_eop,
    input logic    [NBYTES_W-1:0] second_nbytes,
    input wk_mps_e                second_split,
    input logic                   second_uerr,

    // free list
    output logic                   alloc,
    output logic                   alloc_second,
    input  logic [POOL_CELL_W-1:0] free_head,
    input  logic [POOL_CELL_W-1:0] free_second,
    input  logic [  POOL_CELL_W:0] free_count,

    // pool data writes, first cell to bank 0 in phase 2 and bank 1 in phase 0,
    // second cell to bank 0 in phase 3 and bank 1 in phase 1
    output logic                   bank0_write,
    output logic [POOL_CELL_W-1:0] bank0_cell,
    output logic [   2*BEAT_W-1:0] bank0_data,
    output logic                   bank1_write,
    output logic [POOL_CELL_W-1:0] bank1_cell,
    output logic [   2*BEAT_W-1:0] bank1_data,

    // per-beat sideband, one beat a cycle per lane
    output logic    [1:0]                  side_write,
    output logic    [1:0][POOL_CELL_W-1:0] side_cell,
    output logic    [1:0]                  side_beat,
    output logic    [1:0][            7:0] side_value,
    output wk_mps_e [1:0]                  side_split,

    // class of the unit each finished cell belongs to
    output logic                        class_write,
    output logic      [POOL_CELL_W-1:0] class_cell,
    output wk_class_e                   class_value,

    // chain, release, discard and drop
    output logic                   chain_valid,
    output logic [POOL_CELL_W-1:0] chain_tail,
    output logic [POOL_CELL_W-1:0] chain_cell,

    output logic                        done_valid,
    output logic                        done_drop,
    output logic      [POOL_CELL_W-1:0] done_first,
    output logic      [POOL_CELL_W-1:0] done_last,
    output logic      [  POOL_CELL_W:0] done_cells,
    output logic      [     PORT_W-1:0] done_src,
    output wk_class_e                   done_cls,
    output logic      [            2:0] done_tlps,

    output logic                        drop_valid,
    output logic                        drop_unit,
    output logic      [POOL_CELL_W-1:0] drop_first,
    output logic      [POOL_CELL_W-1:0] drop_last,
    output logic      [  POOL_CELL_W:0] drop_cells,
    output logic      [     PORT_W-1:0] drop_src,
    output wk_class_e                   drop_cls,
    output logic                        drop_contained,

    // containment drop of one input's context, in phase 3
    input  logic                                       context_drop,
    input  logic      [   PORT_W-1:0]                  context_port,
    output logic      [NUM_PORTS-1:0]                  context_busy,
    output wk_class_e [NUM_PORTS-1:0]                  context_cls,
    output logic      [NUM_PORTS-1:0][POOL_CELL_W-1:0] context_first,
    output logic      [NUM_PORTS-1:0][  POOL_CELL_W:0] context_cells,
    output logic                                       drop_pending,
    output logic                                       protocol_error
);

  localparam int CELLS_W = POOL_CELL_W + 1;

  function automatic wk_class_e class_of(input logic [BEAT_W-1:0] hdr);
    logic with_data;
    logic [4:0] kind;
    with_data = hdr[6];
    kind = tlp_type(hdr);
    if (kind[4:3] == TYPE_MSG_HI || (with_data && kind == TYPE_MEM)) return CLS_P;
    if (kind == TYPE_CPL || kind == TYPE_CPL_LOCKED) return CLS_CPL;
    return CLS_NP;
  endfunction

  // first cell being received
  logic                                    arrive_q;
  logic      [POOL_CELL_W-1:0]             cell_q;
  logic      [     PORT_W-1:0]             src_q;
  logic                                    sop0_q;
  logic                                    eop_q;
  logic                                    uerr_q;
  logic                                    any_q;
  logic      [            2:0]             tlps_q;
  wk_class_e                               cls_q;
  logic      [     BEAT_W-1:0]             beat0_q;
  logic      [     BEAT_W-1:0]             beat2_q;

  // second cell being received, and the one finished in the last timeslot
  logic                                    second_q;
  logic      [POOL_CELL_W-1:0]             second_cell_q;
  logic                                    second_sop0_q;
  logic                                    second_eop_q;
  logic                                    second_uerr_q;
  logic                                    second_any_q;
  logic      [            2:0]             second_tlps_q;
  wk_class_e                               second_cls_q;
  logic      [            2:0][BEAT_W-1:0] second_beat_q;
  logic                                    finished_q;
  logic      [POOL_CELL_W-1:0]             finished_cell_q;
  logic      [     BEAT_W-1:0]             finished_beat3_q;

  // both cells take their pool cells in phase 0
  assign alloc = phase == 2'd0 && cell_start;
  assign alloc_second = alloc && second_start;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      arrive_q   <= 1'b0;
      second_q   <= 1'b0;
      finished_q <= 1'b0;
    end else if (phase == 2'd0) begin
      arrive_q   <= cell_start;
      second_q   <= cell_start && second_start;
      finished_q <= second_q;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) cell_q <= free_head;
    if (alloc_second) second_cell_q <= free_second;
    if (phase == 2'd0) begin
      finished_cell_q  <= second_cell_q;
      finished_beat3_q <= second_data;
    end
  end

  // beat b of a cell is presented in phase b + 1
  logic beat_ok;
  logic second_ok;
  assign beat_ok   = beat_cell && beat_valid;
  assign second_ok = second_cell && second_valid;

  always_ff @(posedge clk) begin
    if (phase == 2'd1) begin
      src_q   <= beat_src;
      sop0_q  <= beat_ok && beat_sop;
      eop_q   <= beat_ok && beat_eop;
      uerr_q  <= beat_cell && beat_uerr;
      any_q   <= beat_ok;
      tlps_q  <= 3'(beat_ok && beat_sop);
      cls_q   <= class_of(beat_data);
      beat0_q <= beat_data;
    end else if (phase != 2'd0) begin
      eop_q  <= eop_q || (beat_ok && beat_eop);
      uerr_q <= uerr_q || (beat_cell && beat_uerr);
      any_q  <= any_q || beat_ok;
      tlps_q <= tlps_q + 3'(beat_ok && beat_sop);
    end
    if (phase == 2'd3) beat2_q <= beat_data;
  end

  // the second cell's last beat is folded in at phase 0, and the cell is decided in phase 1
  always_ff @(posedge clk) begin
    if (phase == 2'd1) begin
      second_sop0_q <= second_ok && second_sop;
      second_eop_q  <= second_ok && second_eop;
      second_uerr_q <= second_cell && second_uerr;
      second_any_q  <= second_ok;
      second_tlps_q <= 3'(second_ok && second_sop);
      second_cls_q  <= class_of(second_data);
    end else begin
      second_eop_q  <= second_eop_q || (second_ok && second_eop);
      second_uerr_q <= second_uerr_q || (second_cell && second_uerr);
      second_any_q  <= second_any_q || second_ok;
      second_tlps_q <= second_tlps_q + 3'(second_ok && second_sop);
    end
    if (phase != 2'd0) second_beat_q[phase-2'd1] <= second_data;
  end

  assign bank0_write = (arrive_q && phase == 2'd2) || (second_q && phase == 2'd3);
  assign bank0_cell = (phase == 2'd3) ? second_cell_q : cell_q;
  assign bank0_data = (phase == 2'd3) ? {second_beat_q[1], second_beat_q[0]} : {beat_data, beat0_q};
  assign bank1_write = (arrive_q && phase == 2'd0) || (finished_q && phase == 2'd1);
  assign bank1_cell = (phase == 2'd1) ? finished_cell_q : cell_q;
  assign bank1_data = (phase == 2'd1) ? {finished_beat3_q, second_beat_q[2]} : {beat_data, beat2_q};

  assign side_write[0] = arrive_q;
  assign side_write[1] = second_q;
  assign side_cell[0] = cell_q;
  assign side_cell[1] = second_cell_q;
  assign side_beat = phase - 2'd1;
  assign side_value[0] = {
    beat_ok,
    beat_ok && beat_sop,
    beat_ok && beat_eop,
    beat_ok && beat_sop && beat_kill,
    4'(beat_nbytes - 1'b1)
  };

  // a killed request always starts on lane 0
  assign side_value[1] = {
    second_ok, second_ok && second_sop, second_ok && second_eop, 1'b0, 4'(second_nbytes - 1'b1)
  };
  assign side_split[0] = beat_split;
  assign side_split[1] = second_split;

  // The cell being decided, the first in phase 0 with its last beat folded in
  // and the second in phase 1. Both come from the same input.
  logic                        cell_done;
  logic      [POOL_CELL_W-1:0] cell_now;
  logic                        cell_sop0;
  logic                        cell_eop;
  logic                        cell_uerr;
  logic                        cell_any;
  logic      [            2:0] cell_tlps;
  wk_class_e                   cell_cls;

  always_comb begin
    if (phase == 2'd1) begin
      cell_done = finished_q;
      cell_now  = finished_cell_q;
      cell_sop0 = second_sop0_q;
      cell_eop  = second_eop_q;
      cell_uerr = second_uerr_q;
      cell_any  = second_any_q;
      cell_tlps = second_tlps_q;
      cell_cls  = second_cls_q;
    end else begin
      cell_done = arrive_q && phase == 2'd0;
      cell_now  = cell_q;
      cell_sop0 = sop0_q;
      cell_eop  = eop_q || (beat_ok && beat_eop);
      cell_uerr = uerr_q || (beat_cell && beat_uerr);
      cell_any  = any_q || beat_ok;
      cell_tlps = tlps_q + 3'(beat_ok && beat_sop);
      cell_cls  = cls_q;
    end
  end

  // reassembly contexts
  logic      [NUM_PORTS-1:0]                  busy_q;
  logic      [NUM_PORTS-1:0][POOL_CELL_W-1:0] first_q;
  logic      [NUM_PORTS-1:0][POOL_CELL_W-1:0] tail_q;
  logic      [NUM_PORTS-1:0][    CELLS_W-1:0] cells_q;
  logic      [NUM_PORTS-1:0]                  bad_q;
  wk_class_e [NUM_PORTS-1:0]                  ctx_cls_q;

  assign context_busy  = busy_q;
  assign context_cls   = ctx_cls_q;
  assign context_first = first_q;
  assign context_cells = cells_q;

  // decision for the finished cell
  logic               busy;
  logic               stray;
  logic               orphan;
  logic               finish;
  logic               start;
  logic               grow;
  logic [CELLS_W-1:0] grown_cells;
  logic               too_long;

  assign busy        = busy_q[src_q];
  assign grown_cells = cells_q[src_q] + 1'b1;
  assign too_long    = grown_cells > CELLS_W'(MAX_TLP_CELLS);

  // a new start over a partial unit drops the partial one, and a continuation
  // without a start or an empty cell is dropped on its own
  assign orphan      = cell_done && cell_any && cell_sop0 && busy;
  assign stray       = cell_done && (!cell_any || (!cell_sop0 && !busy));
  assign start       = cell_done && cell_any && cell_sop0;
  assign grow        = cell_done && cell_any && !cell_sop0 && busy;
  assign finish      = (start && cell_eop) || (grow && (cell_eop || too_long));

  assign class_write = cell_done;
  assign class_cell  = cell_now;
  assign class_value = cell_sop0 ? cell_cls : ctx_cls_q[src_q];

  assign chain_valid = grow;
  assign chain_tail  = tail_q[src_q];
  assign chain_cell  = cell_now;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      busy_q <= '0;
    end else begin
      if (start) busy_q[src_q] <= !cell_eop;
      else if (grow && finish) busy_q[src_q] <= 1'b0;
      if (context_drop && phase == 2'd3) busy_q[context_port] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first_q[src_q]   <= cell_now;
      tail_q[src_q]    <= cell_now;
      cells_q[src_q]   <= CELLS_W'(1);
      bad_q[src_q]     <= cell_uerr;
      ctx_cls_q[src_q] <= cell_cls;
    end else if (grow) begin
      tail_q[src_q]  <= cell_now;
      cells_q[src_q] <= grown_cells;
      bad_q[src_q]   <= bad_q[src_q] || cell_uerr;
    end
  end

  // completed unit, in phase 1 for the first cell and phase 2 for the second
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      done_src  <= src_q;
      done_last <= cell_now;
      if (start) begin
        done_drop  <= cell_uerr;
        done_first <= cell_now;
        done_cells <= CELLS_W'(1);
        done_cls   <= cell_cls;
        done_tlps  <= cell_tlps;
      end else begin
        done_drop  <= bad_q[src_q] || cell_uerr || too_long;
        done_first <= first_q[src_q];
        done_cells <= grown_cells;
        done_cls   <= ctx_cls_q[src_q];
        done_tlps  <= 3'd1;
      end
    end
  end

  // phase 3: dropped chains
  logic                   held_valid_q;
  logic                   held_unit_q;
  logic [POOL_CELL_W-1:0] held_first_q;
  logic [POOL_CELL_W-1:0] held_last_q;
  logic [    CELLS_W-1:0] held_cells_q;
  logic [     PORT_W-1:0] held_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      held_valid_q <= 1'b0;
    end else if (orphan || stray) begin
      held_valid_q <= 1'b1;
    end else if (phase == 2'd3 && !context_drop) begin
      held_valid_q <= 1'b0;
    end
  end

  assign drop_pending = held_valid_q;

  always_ff @(posedge clk) begin
    if (orphan) begin
      held_unit_q  <= 1'b1;
      held_first_q <= first_q[src_q];
      held_last_q  <= tail_q[src_q];
      held_cells_q <= cells_q[src_q];
      held_src_q   <= src_q;
    end else if (stray) begin
      held_unit_q  <= 1'b0;
      held_first_q <= cell_now;
      held_last_q  <= cell_now;
      held_cells_q <= CELLS_W'(1);
      held_src_q   <= src_q;
    end
  end

  always_comb begin
    drop_valid = 1'b0;
    drop_unit = 1'b0;
    drop_first = held_first_q;
    drop_last = held_last_q;
    drop_cells = held_cells_q;
    drop_src = held_src_q;
    drop_cls = ctx_cls_q[context_port];
    drop_contained = 1'b0;
    if (phase == 2'd3) begin
      if (context_drop) begin
        drop_valid = busy_q[context_port];
        drop_unit = busy_q[context_port];
        drop_first = first_q[context_port];
        drop_last = tail_q[context_port];
        drop_cells = cells_q[context_port];
        drop_src = context_port;
        drop_contained = 1'b1;
      end else if (held_valid_q) begin
        drop_valid = 1'b1;
        drop_unit  = held_unit_q;
      end
    end
  end

  assign protocol_error = orphan || stray || (grow && too_long) ||
      (alloc && free_count < (POOL_CELL_W + 1)'(1) + (POOL_CELL_W + 1)'(alloc_second)) ||
      (second_start && phase == 2'd0 && !cell_start);

endmodule
