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

    // granted cell, in the grant cycle
    input logic                          grant,
    input logic    [VOQ_CELL_W-1:0]      grant_cell,
    input logic                          grant_single,
    input logic    [CELL_BEATS-1:0]      grant_valid,
    input logic    [CELL_BEATS-1:0]      grant_sop,
    input logic    [CELL_BEATS-1:0]      grant_eop,
    input logic    [CELL_BEATS-1:0][3:0] grant_bytes,
    input logic                          grant_first,
    input logic                          grant_last,
    input wk_mps_e                       grant_split,
    input logic                          grant_corrupt,

    // crossbar reads of the two banks
    output logic [           1:0]             read_req,
    output logic [VOQ_CELL_W-1:0]             read_addr,
    input  logic [           1:0][BANK_W-1:0] read_data,
    input  logic [           1:0]             read_dbe,

    // cell sent, back to the free pool
    output logic                  free_valid,
    output logic [VOQ_CELL_W-1:0] free_cell,

    wk_cell_if.src cell_out
);

  typedef struct packed {
    logic                       valid;
    logic [CELL_BEATS-1:0]      beat_valid;
    logic [CELL_BEATS-1:0]      beat_sop;
    logic [CELL_BEATS-1:0]      beat_eop;
    logic [CELL_BEATS-1:0][3:0] beat_bytes;
    wk_mps_e                    split;
    logic                       corrupt;
  } wk_send_t;

  wk_send_t                  read_q;
  wk_send_t                  out_q;
  wk_send_t                  granted;
  logic     [VOQ_CELL_W-1:0] cell_q;
  logic     [    BEAT_W-1:0] high0_q;
  logic     [    BEAT_W-1:0] high1_q;
  logic                      uerr0_q;
  logic                      uerr1_q;
  logic     [           1:0] beat;
  logic                      uerr;

  // a long tlp shows its beat pattern only in its last cell
  always_comb begin
    granted.valid   = grant;
    granted.split   = grant_split;
    granted.corrupt = grant_corrupt;
    if (grant_single || grant_last) begin
      granted.beat_valid = grant_valid;
      granted.beat_sop   = grant_sop;
      granted.beat_eop   = grant_eop;
      granted.beat_bytes = grant_bytes;
    end else begin
      granted.beat_valid = '1;
      granted.beat_sop   = '0;
      granted.beat_eop   = '0;
      granted.beat_bytes = '0;
    end
    if (!grant_single && grant_first) granted.beat_sop = 4'b0001;
  end

  // grant in phase 0, bank 0 read in phase 1, bank 1 read in phase 3,
  // beats on the crossbar in phases 3, 0, 1 and 2
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      read_q.valid <= 1'b0;
      out_q.valid  <= 1'b0;
    end else begin
      if (phase == 2'd0) read_q.valid <= grant;
      if (phase == 2'd2) out_q.valid <= read_q.valid;
    end
    if (phase == 2'd0 && grant) begin
      read_q <= granted;
      cell_q <= grant_cell;
    end
    if (phase == 2'd2) out_q <= read_q;
  end

  assign read_req[0] = read_q.valid && phase == 2'd1;
  assign read_req[1] = read_q.valid && phase == 2'd3;
  assign read_addr   = cell_q;

  // a cell from a corrupted queue entry is flagged and never reused
  assign free_valid  = read_q.valid && phase == 2'd3 && !read_q.corrupt;
  assign free_cell   = cell_q;

  always_ff @(posedge clk) begin
    if (phase == 2'd3) begin
      high0_q <= read_data[0][BEAT_W+:BEAT_W];
      uerr0_q <= read_dbe[0];
    end
    if (phase == 2'd1) begin
      high1_q <= read_data[1][BEAT_W+:BEAT_W];
      uerr1_q <= read_dbe[1];
    end
  end

  assign beat = phase + 2'd1;

  always_comb begin
    unique case (beat)
      2'd0: uerr = read_dbe[0];
      2'd1: uerr = uerr0_q;
      2'd2: uerr = read_dbe[1];
      default: uerr = uerr1_q;
    endcase
  end

  always_comb begin
    cell_out.cell_valid = '0;
    cell_out.valid = '0;
    cell_out.sop = '0;
    cell_out.eop = '0;
    cell_out.nbytes = '0;
    cell_out.split = '{default: MPS_128};
    cell_out.uerr = '0;
    cell_out.data = '0;
    cell_out.src_port = PORT_W'(INPUT);

    cell_out.cell_valid[0] = out_q.valid;
    cell_out.valid[0] = out_q.valid && out_q.beat_valid[beat];
    cell_out.sop[0] = cell_out.valid[0] && out_q.beat_sop[beat];
    cell_out.eop[0] = cell_out.valid[0] && out_q.beat_eop[beat];
    if (cell_out.valid[0]) begin
      cell_out.nbytes[0] = (out_q.beat_eop[beat] && out_q.beat_bytes[beat] != '0) ?
          NBYTES_W'(out_q.beat_bytes[beat]) : NBYTES_W'(BEAT_BYTES);
    end
    cell_out.split[0] = out_q.split;
    cell_out.uerr[0]  = out_q.valid && (uerr || out_q.corrupt);
    unique case (beat)
      2'd0: cell_out.data[0] = read_data[0][BEAT_W-1:0];
      2'd1: cell_out.data[0] = high0_q;
      2'd2: cell_out.data[0] = read_data[1][BEAT_W-1:0];
      default: cell_out.data[0] = high1_q;
    endcase
    if (!out_q.valid) cell_out.data[0] = '0;
  end

endmodule
