module wk_voq_send
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter int INPUT = 0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               reinit,
    input logic [PHASE_W-1:0] phase,

    // granted cells, in the grant cycle
    input logic                                          grant,
    input logic                                          grant_two,
    input logic                                          grant_next,
    input logic    [VOQ_CELL_W-1:0]                      grant_cell,
    input logic    [VOQ_CELL_W-1:0]                      next_cell,
    input logic    [           1:0]                      grant_single,
    input logic    [           1:0][CELL_BEATS-1:0]      grant_valid,
    input logic    [           1:0][CELL_BEATS-1:0]      grant_sop,
    input logic    [           1:0][CELL_BEATS-1:0]      grant_eop,
    input logic    [           1:0][CELL_BEATS-1:0][3:0] grant_bytes,
    input logic    [           1:0]                      grant_first,
    input logic    [           1:0]                      grant_last,
    input wk_mps_e [           1:0]                      grant_split,
    input logic    [           1:0]                      grant_corrupt,
    input logic                                          grant_np,

    // address of a second cell of the same unit, two cycles after the grant
    input logic [VOQ_CELL_W-1:0] second_cell,
    input logic                  second_dbe,

    // crossbar reads of the two banks
    output logic [1:0]                 read_req,
    output logic [1:0][VOQ_CELL_W-1:0] read_addr,
    input  logic [1:0][    BANK_W-1:0] read_data,
    input  logic [1:0]                 read_dbe,

    // cells sent, back to the free pool
    output logic                  free_valid,
    output logic [VOQ_CELL_W-1:0] free_cell,
    output logic                  idle,

    // a tlp of a non-posted sub-queue starts on lane 0
    output logic np_start,

    // reinitialization and request count of input 8, for the tracker
    input logic purge,
    input logic empty,

    wk_cell_if.src   cell_out,
    wk_depart_if.voq depart
);

  typedef struct packed {
    logic                       valid;
    logic [CELL_BEATS-1:0]      beat_valid;
    logic [CELL_BEATS-1:0]      beat_sop;
    logic [CELL_BEATS-1:0]      beat_eop;
    logic [CELL_BEATS-1:0][3:0] beat_bytes;
    wk_mps_e                    split;
    logic                       corrupt;
    logic                       np;
  } wk_send_t;

  wk_send_t [           1:0]                 read_q;
  wk_send_t [           1:0]                 out_q;
  wk_send_t [           1:0]                 granted;
  logic     [           1:0][VOQ_CELL_W-1:0] cell_q;
  logic                                      next_q;
  logic     [VOQ_CELL_W-1:0]                 next_cell_q;
  logic     [VOQ_CELL_W-1:0]                 second_addr;
  logic     [VOQ_CELL_W-1:0]                 second_free_q;
  logic                                      second_free_valid_q;
  logic     [           1:0][    BEAT_W-1:0] low_q;
  logic     [           1:0][    BEAT_W-1:0] high_q;
  logic     [           1:0]                 low_uerr_q;
  logic     [           1:0][    BEAT_W-1:0] second_high_q;
  logic     [           1:0]                 second_uerr_q;
  logic     [           1:0]                 lane_uerr;
  logic     [           1:0][    BEAT_W-1:0] lane_data;

  // a long tlp shows its beat pattern only in its last cell
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      granted[lane].valid   = grant && (lane == 0 || grant_two);
      granted[lane].split   = grant_split[lane];
      granted[lane].corrupt = grant_corrupt[lane];
      granted[lane].np      = grant_np && lane == 0;
      if (grant_single[lane] || grant_last[lane]) begin
        granted[lane].beat_valid = grant_valid[lane];
        granted[lane].beat_sop   = grant_sop[lane];
        granted[lane].beat_eop   = grant_eop[lane];
        granted[lane].beat_bytes = grant_bytes[lane];
      end else begin
        granted[lane].beat_valid = '1;
        granted[lane].beat_sop   = '0;
        granted[lane].beat_eop   = '0;
        granted[lane].beat_bytes = '0;
      end
      if (!grant_single[lane] && grant_first[lane]) granted[lane].beat_sop = 4'b0001;
    end
  end

  // Grant in phase 0. The first cell reads bank 0 in phase 1 and bank 1 in
  // phase 3, the second bank 0 in phase 2 and bank 1 in the next phase 0.
  // Both lanes put beats 0 to 3 on the crossbar in phases 0 to 3 of the next timeslot.
  // The valid bits are assigned last, because the whole-record copies above
  // them would otherwise override a reset or reinitialization.
  always_ff @(posedge clk) begin
    if (phase == 2'd0 && grant) begin
      read_q[0]   <= granted[0];
      read_q[1]   <= granted[1];
      cell_q[0]   <= grant_cell;
      next_q      <= grant_next;
      next_cell_q <= next_cell;
    end
    if (phase == 2'd2) begin
      cell_q[1] <= second_addr;
      if (second_dbe && !next_q) read_q[1].corrupt <= 1'b1;
    end
    if (phase == 2'd3) begin
      out_q[0] <= read_q[0];
      out_q[1] <= read_q[1];
    end

    if (!rst_n || reinit) begin
      read_q[0].valid <= 1'b0;
      read_q[1].valid <= 1'b0;
      out_q[0].valid  <= 1'b0;
      out_q[1].valid  <= 1'b0;
    end else begin
      if (phase == 2'd0) begin
        read_q[0].valid <= granted[0].valid;
        read_q[1].valid <= granted[1].valid;
      end
      if (phase == 2'd3) begin
        out_q[0].valid <= read_q[0].valid;
        out_q[1].valid <= read_q[1].valid;
      end
    end
  end

  // the first cell of the unit behind is known at the grant
  assign second_addr = next_q ? next_cell_q : second_cell;

  always_comb begin
    read_req  = '0;
    read_addr = cell_q;
    unique case (phase)
      2'd1: read_req[0] = read_q[0].valid;
      2'd2: begin
        read_req[0]  = read_q[1].valid;
        read_addr[0] = second_addr;
      end
      2'd3: read_req[1] = read_q[0].valid;
      default: read_req[1] = out_q[1].valid;
    endcase
    if (phase == 2'd3) read_addr[1] = cell_q[0];
  end

  // The first cell returns in phase 3 and the second in phase 1, so the flush
  // frees cells only in phases 0 and 2. A cell from a corrupted queue entry is
  // flagged and never reused.
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      second_free_valid_q <= 1'b0;
    end else if (phase == 2'd0) begin
      second_free_valid_q <= out_q[1].valid && !out_q[1].corrupt;
    end
    if (phase == 2'd0) second_free_q <= cell_q[1];
  end

  assign idle = !read_q[0].valid && !read_q[1].valid && !out_q[0].valid && !out_q[1].valid &&
      !second_free_valid_q;

  always_comb begin
    free_valid = 1'b0;
    free_cell  = cell_q[0];
    if (phase == 2'd3) begin
      free_valid = read_q[0].valid && !read_q[0].corrupt;
    end else if (phase == 2'd1) begin
      free_valid = second_free_valid_q;
      free_cell  = second_free_q;
    end
  end

  // bank words, held until their beats are due
  always_ff @(posedge clk) begin
    if (phase == 2'd3) begin
      low_q[0]      <= read_data[0][BEAT_W-1:0];
      high_q[0]     <= read_data[0][BEAT_W+:BEAT_W];
      low_uerr_q[0] <= read_dbe[0];
    end
    if (phase == 2'd0) begin
      second_high_q[0] <= read_data[0][BEAT_W+:BEAT_W];
      second_uerr_q[0] <= read_dbe[0];
    end
    if (phase == 2'd1) begin
      low_q[1]      <= read_data[1][BEAT_W-1:0];
      high_q[1]     <= read_data[1][BEAT_W+:BEAT_W];
      low_uerr_q[1] <= read_dbe[1];
    end
    if (phase == 2'd2) begin
      second_high_q[1] <= read_data[1][BEAT_W+:BEAT_W];
      second_uerr_q[1] <= read_dbe[1];
    end
  end

  always_comb begin
    unique case (phase)
      2'd0: begin
        lane_data[0] = low_q[0];
        lane_uerr[0] = low_uerr_q[0];
        lane_data[1] = read_data[0][BEAT_W-1:0];
        lane_uerr[1] = read_dbe[0];
      end
      2'd1: begin
        lane_data[0] = high_q[0];
        lane_uerr[0] = low_uerr_q[0];
        lane_data[1] = second_high_q[0];
        lane_uerr[1] = second_uerr_q[0];
      end
      2'd2: begin
        lane_data[0] = low_q[1];
        lane_uerr[0] = low_uerr_q[1];
        lane_data[1] = read_data[1][BEAT_W-1:0];
        lane_uerr[1] = read_dbe[1];
      end
      default: begin
        lane_data[0] = high_q[1];
        lane_uerr[0] = low_uerr_q[1];
        lane_data[1] = second_high_q[1];
        lane_uerr[1] = second_uerr_q[1];
      end
    endcase
  end

  assign np_start = out_q[0].valid && out_q[0].np && out_q[0].beat_valid[phase] &&
      out_q[0].beat_sop[phase];

  // departure check of host requests at input 8, a corrupted header is left to the uerr discard
  logic kill;

  assign depart.purge = purge;
  assign depart.empty = empty;

  if (INPUT == HOST_PORT) begin : g_depart
    logic              beat_sop;
    logic              beat_uerr;
    logic [BEAT_W-1:0] beat_data;
    logic              request;
    logic [       2:0] format;
    logic [       4:0] kind;

    // lane 0 only, a host request never starts in a second cell
    assign beat_sop = out_q[0].valid && out_q[0].beat_valid[phase] && out_q[0].beat_sop[phase];
    assign beat_uerr = out_q[0].valid && (lane_uerr[0] || out_q[0].corrupt);
    assign beat_data = out_q[0].valid ? lane_data[0] : '0;

    assign format = tlp_fmt(beat_data);
    assign kind = tlp_type(beat_data);
    assign request = beat_sop && !beat_uerr && kind[4:3] != TYPE_MSG_HI &&
        !((format == FMT_3DW_DATA || format == FMT_4DW_DATA) && kind == TYPE_MEM) &&
        kind != TYPE_CPL && kind != TYPE_CPL_LOCKED;
    assign depart.check = request;
    assign depart.tag = tlp_tag(beat_data);
    assign kill = request && !depart.live;
  end else begin : g_no_depart
    assign depart.check = 1'b0;
    assign depart.tag   = '0;
    assign kill         = 1'b0;
  end

  always_comb begin
    cell_out.src_port = PORT_W'(INPUT);
    for (int lane = 0; lane < 2; lane++) begin
      cell_out.cell_valid[lane] = out_q[lane].valid;
      cell_out.valid[lane] = out_q[lane].valid && out_q[lane].beat_valid[phase];
      cell_out.sop[lane] = cell_out.valid[lane] && out_q[lane].beat_sop[phase];
      cell_out.eop[lane] = cell_out.valid[lane] && out_q[lane].beat_eop[phase];
      cell_out.nbytes[lane] = '0;
      if (cell_out.valid[lane]) begin
        cell_out.nbytes[lane] = (out_q[lane].beat_eop[phase] && out_q[lane].beat_bytes[phase] != '0) ?
            NBYTES_W'(out_q[lane].beat_bytes[phase]) : NBYTES_W'(BEAT_BYTES);
      end
      cell_out.split[lane] = out_q[lane].split;
      cell_out.uerr[lane]  = out_q[lane].valid && (lane_uerr[lane] || out_q[lane].corrupt);
      cell_out.data[lane]  = out_q[lane].valid ? lane_data[lane] : '0;
    end
    cell_out.kill = XBAR_LANES'(kill);
  end

endmodule
