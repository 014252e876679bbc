module wk_voq_flush
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT   = 0,
    parameter int UNITS_W = VOQ_CELL_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush_valid,
    input logic [ PORT_W-1:0] flush_port,
    input logic               purge,
    input logic               send_idle,
    input logic [PHASE_W-1:0] phase,
    input logic               ido_cpl_en,

    // head units
    input logic     [NUM_SQ-1:0]                 head_valid,
    input wk_unit_t [NUM_SQ-1:0]                 head_unit,
    input logic     [NUM_SQ-1:0][VOQ_CELL_W-1:0] head_cur,
    input logic     [NUM_SQ-1:0]                 head_busy,
    input logic     [NUM_SQ-1:0]                 head_corrupt,
    input logic     [NUM_SQ-1:0][   UNITS_W-1:0] unit_count,

    output logic                take_valid,
    output logic     [SQ_W-1:0] take_sq,
    output wk_take_e            take_kind,

    // discarded cells
    input  logic                  pool_room,
    output logic                  free_valid,
    output logic [VOQ_CELL_W-1:0] free_cell,

    // read and rewrite of a request cell
    output logic [           1:0]             read_req,
    output logic [VOQ_CELL_W-1:0]             read_addr,
    input  logic [           1:0]             read_grant,
    input  logic [           1:0]             read_back,
    input  logic [           1:0][BANK_W-1:0] read_data,
    output logic [           1:0]             write_push,
    output logic [VOQ_CELL_W-1:0]             write_addr,
    output logic [           1:0][BANK_W-1:0] write_data,
    input  logic [           1:0]             write_ready,

    output logic     move_valid,
    output wk_unit_t move_unit,
    input  logic     move_ready,

    output logic                 stopping,
    output logic                 reinit,
    output logic                 clear,
    output logic [   PORT_W-1:0] clear_voq,
    output logic [NUM_PORTS-1:0] flushing,
    input  logic                 discard_idle,
    output logic                 done
);

  typedef enum logic [3:0] {
    FLUSH_IDLE,
    // The cells of grants taken before the input empties itself finish
    // crossing first, because a cell cut short breaks the crossbar's timeslot.
    FLUSH_SETTLE,
    FLUSH_REINIT,
    FLUSH_WALK,
    // Writes queued before the rewrite reach the banks within four cycles,
    // so the flush waits that long before it reads the cell.
    FLUSH_QUIET,
    FLUSH_READ0,
    FLUSH_READ1,
    FLUSH_DATA,
    FLUSH_WRITE,
    FLUSH_MOVE,
    FLUSH_APPEND,
    FLUSH_CLEAR,
    FLUSH_DRAIN,
    FLUSH_DONE
  } wk_flush_state_e;

  wk_flush_state_e                              state_q;
  logic            [    PORT_W-1:0]             port_q;
  logic                                         self_q;
  wk_class_e                                    cls_q;
  logic            [           1:0]             have_q;
  logic            [           1:0]             wrote_q;
  logic            [           1:0]             quiet_q;
  logic            [CELL_BEATS-1:0][BEAT_W-1:0] beats_q;
  wk_unit_t                                     append_q;

  logic            [      SQ_W-1:0]             sq;
  logic                                         convert;
  logic                                         ready;
  wk_unit_t                                     unit;
  wk_unit_t                                     moved_unit;
  logic            [CELL_BEATS-1:0][BEAT_W-1:0] rewritten;

  assign sq = sq_index(port_q, cls_q);
  assign unit = head_unit[sq];
  assign convert = cls_q == CLS_NP && INPUT != HOST_PORT;

  // the grant cycle belongs to the scheduler
  assign ready = head_valid[sq] && !head_busy[sq] && phase != 2'd0;

  assign take_sq = sq;
  assign take_kind = (state_q == FLUSH_MOVE) ? TAKE_MOVE : TAKE_DISCARD;
  assign take_valid =
      (state_q == FLUSH_WALK && unit_count[sq] != '0 && !convert && ready && pool_room) ||
      (state_q == FLUSH_MOVE && ready);
  assign free_valid = state_q == FLUSH_WALK && take_valid && !head_corrupt[sq];
  assign free_cell = head_cur[sq];

  assign stopping = state_q == FLUSH_SETTLE;
  assign reinit = state_q == FLUSH_REINIT;
  assign clear = state_q == FLUSH_CLEAR;
  assign clear_voq = port_q;
  assign done = state_q == FLUSH_DONE;

  always_comb begin
    flushing = '0;
    if (state_q != FLUSH_IDLE && state_q != FLUSH_SETTLE && state_q != FLUSH_REINIT &&
        state_q != FLUSH_DONE) begin
      flushing[port_q] = 1'b1;
    end
  end

  // request cell rewritten as unsupported request completions in place
  always_comb begin
    for (int b = 0; b < CELL_BEATS; b++) begin
      rewritten[b] = unit.beat_sop[b] ? ur_completion(beats_q[b], port_q, ido_cpl_en) : '0;
    end
  end

  assign read_req[0] = state_q == FLUSH_READ0;
  assign read_req[1] = state_q == FLUSH_READ1;
  assign read_addr   = head_cur[sq];
  assign write_push  = (state_q == FLUSH_WRITE) ? (~wrote_q & write_ready) : 2'b00;
  assign write_addr  = head_cur[sq];
  assign write_data  = {{rewritten[3], rewritten[2]}, {rewritten[1], rewritten[0]}};

  always_comb begin
    moved_unit = unit;
    moved_unit.cells = CELLS_W'(1);
    moved_unit.last = unit.first;
    moved_unit.beat_valid = unit.beat_sop;
    moved_unit.beat_eop = unit.beat_sop;
    for (int b = 0; b < CELL_BEATS; b++)
    moved_unit.beat_bytes[b] = unit.beat_sop[b] ? UR_BYTES : 4'd0;
    moved_unit.short_rcb = '0;
    moved_unit.relax = 1'b0;
    moved_unit.ido = 1'b0;
    moved_unit.hash = '0;
    for (int m = 0; m < NUM_MPS; m++) begin
      moved_unit.need_hdr[m]  = NEED_HDR_W'(unit.tlps);
      moved_unit.need_data[m] = '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (read_back[w]) beats_q[2*w+:2] <= read_data[w];
    end
  end

  // held unit for the append after the take
  always_ff @(posedge clk) begin
    if (state_q == FLUSH_MOVE && ready) append_q <= moved_unit;
  end

  assign move_valid = state_q == FLUSH_APPEND;
  assign move_unit  = append_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FLUSH_IDLE;
      port_q  <= '0;
      self_q  <= 1'b0;
      cls_q   <= CLS_P;
      have_q  <= '0;
      wrote_q <= '0;
      quiet_q <= '0;
    end else begin
      unique case (state_q)
        FLUSH_IDLE: begin
          self_q <= 1'b0;
          if (flush_valid) begin
            port_q  <= flush_port;
            cls_q   <= CLS_P;
            state_q <= (flush_port == PORT_W'(INPUT)) ? FLUSH_SETTLE : FLUSH_WALK;
          end else if (purge) begin
            port_q  <= PORT_W'(INPUT);
            self_q  <= 1'b1;
            state_q <= FLUSH_SETTLE;
          end
        end
        FLUSH_SETTLE: if (send_idle) state_q <= FLUSH_REINIT;
        FLUSH_REINIT: state_q <= FLUSH_DRAIN;
        FLUSH_WALK: begin
          if (unit_count[sq] == '0) begin
            if (cls_q == CLS_CPL) state_q <= FLUSH_CLEAR;
            else cls_q <= wk_class_e'(cls_q + 1'b1);
          end else if (convert && ready) begin
            state_q <= FLUSH_QUIET;
            quiet_q <= '0;
          end
        end
        FLUSH_QUIET: begin
          have_q  <= '0;
          wrote_q <= '0;
          quiet_q <= quiet_q + 1'b1;
          if (quiet_q == '1) state_q <= FLUSH_READ0;
        end
        FLUSH_READ0: if (read_grant[0]) state_q <= FLUSH_READ1;
        FLUSH_READ1: if (read_grant[1]) state_q <= FLUSH_DATA;
        FLUSH_DATA: if ((have_q | read_back) == 2'b11) state_q <= FLUSH_WRITE;
        FLUSH_WRITE: if ((wrote_q | write_push) == 2'b11) state_q <= FLUSH_MOVE;
        FLUSH_MOVE: if (ready) state_q <= FLUSH_APPEND;
        FLUSH_APPEND: if (move_ready) state_q <= FLUSH_WALK;
        FLUSH_CLEAR: state_q <= FLUSH_DRAIN;
        FLUSH_DRAIN: if (discard_idle) state_q <= self_q ? FLUSH_IDLE : FLUSH_DONE;
        FLUSH_DONE: if (!flush_valid || flush_port != port_q) state_q <= FLUSH_IDLE;
        default: state_q <= FLUSH_IDLE;
      endcase
      if (state_q == FLUSH_READ0 || state_q == FLUSH_READ1 || state_q == FLUSH_DATA) begin
        have_q <= have_q | read_back;
      end
      if (state_q == FLUSH_WRITE) wrote_q <= wrote_q | write_push;
    end
  end

endmodule
