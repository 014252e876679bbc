module wk_ecc_ram
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter  int WORDS  = 512,
    parameter  int DATA_W = 256,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    output logic              rvalid,
    output logic [DATA_W-1:0] rdata,
    output logic              rd_sbe,
    output logic              rd_dbe,
    output logic [ADDR_W-1:0] rd_addr,

    input  logic              scrub_req,
    output logic              scrub_ack,
    output logic [ADDR_W-1:0] scrub_addr,
    output logic              scrub_sbe,
    output logic              scrub_dbe,

    output logic init_done
);

  // Free-list memory with the read timing of the real one, reduced to what
  // the proof needs. It keeps only where the followed cell was last written
  // and returns some other cell in every other place. A write that puts the
  // followed cell into a second word below the one written, which the free
  // list fills from the bottom, or twice into one word, sets duplicate, which the harness asserts low. The
  // followed cell is loaded in reset and kept. The undriven signals are chosen
  // by the solver in every cycle: seed gives the followed cell, upset makes a
  // read uncorrectable and other fills the remaining places. Scrubbing never
  // runs, because a scrub write-back leaves the contents unchanged.
  localparam int SLOT_W = $clog2(FREE_WORD_CELLS);

  logic [     VOQ_CELL_W-1:0]                 seed;
  logic [     VOQ_CELL_W-1:0]                 track;
  logic                                       upset;
  logic [FREE_WORD_CELLS-1:0][VOQ_CELL_W-1:0] other;
  logic                                       stored_q;
  logic [         ADDR_W-1:0]                 stored_word_q;
  logic [         SLOT_W-1:0]                 stored_slot_q;
  logic                                       duplicate_q;
  logic [FREE_WORD_CELLS-1:0]                 written;
  logic [FREE_WORD_CELLS-1:0][VOQ_CELL_W-1:0] word;
  logic [                1:0]                 read_pipe_q;
  logic [         DATA_W-1:0]                 read_data_q;
  logic [         ADDR_W-1:0]                 read_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) track <= seed;
  end

  always_comb begin
    for (int c = 0; c < FREE_WORD_CELLS; c++) begin
      written[c] = wdata[c*VOQ_CELL_W+:VOQ_CELL_W] == track;
      word[c] = (stored_q && stored_word_q == addr && stored_slot_q == SLOT_W'(c)) ? track :
          ((other[c] != track) ? other[c] : ~track);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_q    <= 1'b0;
      duplicate_q <= 1'b0;
    end else if (req && we) begin
      if (written != '0) begin
        stored_q <= 1'b1;
        stored_word_q <= addr;
        for (int c = FREE_WORD_CELLS - 1; c >= 0; c--) begin
          if (written[c]) stored_slot_q <= SLOT_W'(c);
        end
        if ($countones(written) > 1 || (stored_q && stored_word_q < addr)) begin
          duplicate_q <= 1'b1;
        end
      end else if (stored_q && stored_word_q == addr) begin
        stored_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      read_data_q <= DATA_W'(word);
      read_addr_q <= addr;
    end
    if (read_pipe_q[0]) begin
      rdata   <= read_data_q;
      rd_addr <= read_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
      rd_dbe      <= 1'b0;
    end else begin
      read_pipe_q <= {read_pipe_q[0], req && !we};
      rd_dbe      <= read_pipe_q[0] && upset;
    end
  end

  assign rvalid     = read_pipe_q[1];
  assign rd_sbe     = 1'b0;
  assign scrub_ack  = 1'b0;
  assign scrub_addr = '0;
  assign scrub_sbe  = 1'b0;
  assign scrub_dbe  = 1'b0;
  assign init_done  = 1'b1;

endmodule
