module wk_ecc_ram
  import wk_prim_pkg::*;
#(
    parameter  int WORDS  = 512,
    parameter  int DATA_W = 256,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // functional port
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    output logic              rvalid,
    output logic [DATA_W-1:0] rdata,
    output logic              rd_sbe,
    output logic              rd_dbe,
    output logic [ADDR_W-1:0] rd_addr,

    // scrub port
    input  logic              scrub_req,
    output logic              scrub_ack,
    output logic [ADDR_W-1:0] scrub_addr,
    output logic              scrub_sbe,
    output logic              scrub_dbe,

    output logic init_done
);

  localparam int READ_LATENCY = 2;

  localparam int LANE_W = 64;
  localparam int LANES = ceil_div(DATA_W, LANE_W);
  localparam int LAST_LANE_W = DATA_W - (LANES - 1) * LANE_W;
  localparam int LANE_CODE_W = LANE_W + secded_check_width(LANE_W);
  localparam int LAST_CODE_W = LAST_LANE_W + secded_check_width(LAST_LANE_W);
  localparam int CODE_W = (LANES - 1) * LANE_CODE_W + LAST_CODE_W;

  // words whose uncorrectable lanes the scrub port has reported
  localparam int REPORTED_WORDS = 4;

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_CHECK
  } wk_scrub_state_e;

  wk_scrub_state_e                                  scrub_state_q;
  logic            [        ADDR_W-1:0]             scrub_ptr_q;
  logic            [        DATA_W-1:0]             scrub_data_q;
  logic                                             found_sbe_q;
  logic            [         LANES-1:0]             found_lanes_q;
  logic                                             found_dbe;
  logic                                             raced_q;
  logic                                             scrub_read;
  logic                                             scrub_write;
  logic                                             write_hit;
  logic                                             raced;
  logic                                             need_write;
  logic                                             scrub_done;

  logic                                             ram_en;
  logic                                             ram_we;
  logic            [        ADDR_W-1:0]             ram_addr;
  logic            [        DATA_W-1:0]             write_data;
  logic            [        CODE_W-1:0]             ram_wdata;
  logic            [        CODE_W-1:0]             ram_rdata;
  logic            [        DATA_W-1:0]             read_data;
  logic            [         LANES-1:0]             lane_sbe;
  logic            [         LANES-1:0]             lane_dbe;
  logic            [  READ_LATENCY-1:0]             read_pipe_q;
  logic                                             init_q;
  logic            [        ADDR_W-1:0]             init_addr_q;
  logic                                             access;
  logic            [        ADDR_W-1:0]             read_addr_q;

  logic            [REPORTED_WORDS-1:0][ADDR_W-1:0] reported_addr_q;
  logic            [REPORTED_WORDS-1:0][ LANES-1:0] reported_lanes_q;
  logic            [REPORTED_WORDS-1:0]             reported_valid;
  logic            [REPORTED_WORDS-1:0]             reported_free;
  logic            [REPORTED_WORDS-1:0]             known_hit;
  logic            [REPORTED_WORDS-1:0]             known_hit_q;
  logic            [         LANES-1:0]             known_lanes;
  logic            [         LANES-1:0]             known_lanes_q;
  logic                                             record;

  // initialization writes every word once with valid check bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == ADDR_W'(WORDS - 1)) init_q <= 1'b0;
    end
  end

  assign init_done  = !init_q;

  // port arbitration, functional accesses are ignored until initialization ends
  assign access     = req && init_done;
  assign ram_en     = rst_n && (init_q || access || scrub_read || scrub_write);
  assign ram_we     = init_q || (access ? we : scrub_write);
  assign ram_addr   = init_q ? init_addr_q : access ? addr : scrub_ptr_q;
  assign write_data = init_q ? '0 : access ? wdata : scrub_data_q;

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int DATA_BITS = (lane == LANES - 1) ? LAST_LANE_W : LANE_W;
    localparam int CODE_BITS = (lane == LANES - 1) ? LAST_CODE_W : LANE_CODE_W;

    // verilator lint_off UNUSEDSIGNAL
    // the syndrome is not needed here, only the error flags
    logic [CODE_BITS-DATA_BITS-1:0] syndrome;
    // verilator lint_on UNUSEDSIGNAL

    wk_secded_enc #(
        .DATA_W(DATA_BITS)
    ) u_enc (
        .data    (write_data[lane*LANE_W+:DATA_BITS]),
        .codeword(ram_wdata[lane*LANE_CODE_W+:CODE_BITS])
    );

    wk_secded_dec #(
        .DATA_W(DATA_BITS)
    ) u_dec (
        .codeword(ram_rdata[lane*LANE_CODE_W+:CODE_BITS]),
        .data    (read_data[lane*LANE_W+:DATA_BITS]),
        .sbe     (lane_sbe[lane]),
        .dbe     (lane_dbe[lane]),
        .syndrome(syndrome)
    );
  end

  // rdata of the ram is only sampled in the cycle after a read
  wk_ram_1rw #(
      .WORDS     (WORDS),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // functional read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
      rd_sbe      <= 1'b0;
      rd_dbe      <= 1'b0;
    end else begin
      read_pipe_q <= {read_pipe_q[READ_LATENCY-2:0], access && !we};
      rd_sbe      <= read_pipe_q[0] && (|lane_sbe);
      rd_dbe      <= read_pipe_q[0] && (|lane_dbe);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pipe_q[0]) rdata <= read_data;
  end

  // address of the word whose flags are presented, for the error log
  always_ff @(posedge clk) begin
    if (access && !we) read_addr_q <= addr;
    if (read_pipe_q[0]) rd_addr <= read_addr_q;
  end

  assign rvalid      = read_pipe_q[READ_LATENCY-1];

  // scrub slot
  assign scrub_read  = rst_n && init_done && (scrub_state_q == SCRUB_IDLE) && scrub_req && !req;
  assign write_hit   = access && we && (addr == scrub_ptr_q);
  assign raced       = raced_q || write_hit;

  // A word with an uncorrectable lane is never written back, because the
  // re-encoded word would hide the error.
  assign found_dbe   = |found_lanes_q;
  assign need_write  = found_sbe_q && !found_dbe;
  assign scrub_write = rst_n && (scrub_state_q == SCRUB_CHECK) && need_write && !raced && !req;
  assign scrub_done  = (scrub_state_q == SCRUB_CHECK) && (!need_write || raced || !req);

  always_ff @(posedge clk) begin
    if (scrub_state_q == SCRUB_READ) scrub_data_q <= read_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_ptr_q   <= '0;
      found_sbe_q   <= 1'b0;
      found_lanes_q <= '0;
      known_lanes_q <= '0;
      known_hit_q   <= '0;
      raced_q       <= 1'b0;
      scrub_ack     <= 1'b0;
      scrub_addr    <= '0;
      scrub_sbe     <= 1'b0;
      scrub_dbe     <= 1'b0;
    end else begin
      scrub_ack <= scrub_done;
      scrub_sbe <= scrub_done && need_write;
      scrub_dbe <= scrub_done && |(found_lanes_q & ~known_lanes_q);
      if (scrub_done) scrub_addr <= scrub_ptr_q;

      unique case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_read) scrub_state_q <= SCRUB_READ;
        end
        SCRUB_READ: begin
          found_sbe_q   <= |lane_sbe;
          found_lanes_q <= lane_dbe;
          known_lanes_q <= known_lanes;
          known_hit_q   <= known_hit;
          raced_q       <= write_hit;
          scrub_state_q <= SCRUB_CHECK;
        end
        SCRUB_CHECK: begin
          raced_q <= raced;
          if (scrub_done) begin
            scrub_state_q <= SCRUB_IDLE;
            scrub_ptr_q   <= (scrub_ptr_q == ADDR_W'(WORDS - 1)) ? '0 : scrub_ptr_q + 1'b1;
          end
        end
        default: scrub_state_q <= SCRUB_IDLE;
      endcase
    end
  end

  // reported words
  always_comb begin
    known_lanes = '0;
    for (int entry = 0; entry < REPORTED_WORDS; entry++) begin
      reported_valid[entry] = |reported_lanes_q[entry];
      known_hit[entry] = reported_valid[entry] && reported_addr_q[entry] == scrub_ptr_q;
      if (known_hit[entry]) known_lanes = known_lanes | reported_lanes_q[entry];
    end
  end

  assign reported_free = ~reported_valid & (reported_valid + 1'b1);

  // A word is kept with the lanes that its last scrub found uncorrectable, and
  // only lanes not kept yet are reported, so an upset left in place is reported
  // once. A word rewritten during its scrub is not kept, and a word found while
  // every entry is taken is reported again on its next scrub.
  assign record = scrub_done && !raced;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < REPORTED_WORDS; entry++) begin
      if (!rst_n) begin
        reported_lanes_q[entry] <= '0;
      end else if (access && we && reported_valid[entry] && reported_addr_q[entry] == addr) begin
        reported_lanes_q[entry] <= '0;
      end else if (record && (known_hit_q[entry] ||
                              (found_dbe && known_hit_q == '0 && reported_free[entry]))) begin
        reported_lanes_q[entry] <= found_lanes_q;
        reported_addr_q[entry]  <= scrub_ptr_q;
      end
    end
  end

endmodule
