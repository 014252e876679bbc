module wk_voq_free
  import wk_pkg::*;
  import wk_voq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reinit,

    // allocation
    input  logic                  pop,
    output logic                  pop_ok,
    output logic [VOQ_CELL_W-1:0] pop_cell,

    // release
    input  logic                  push,
    input  logic [VOQ_CELL_W-1:0] push_cell,
    output logic                  push_room,

    output logic           [VOQ_CELL_W:0] free_cells,
    output logic                          dbe,
           wk_scrub_if.ram                scrub
);

  localparam int COUNT_W = $clog2(STACK_CELLS + 1);
  localparam int SP_W = $clog2(FREE_WORDS + 1);
  localparam int WORD_ADDR_W = $clog2(FREE_WORDS);
  localparam int SPILL_LEVEL = 12;
  localparam int FILL_LEVEL = 6;
  localparam int ROOM_LEVEL = 12;

  logic [STACK_CELLS-1:0][VOQ_CELL_W-1:0] stack_q;
  logic [    COUNT_W-1:0]                 count_q;
  logic [       SP_W-1:0]                 sp_q;
  logic [   VOQ_CELL_W:0]                 fresh_q;
  logic                                   fill_busy_q;
  logic [   VOQ_CELL_W:0]                 free_q;

  logic                                   from_stack;
  logic                                   take;
  logic                                   fill_issue;
  logic                                   fill_back;
  logic                                   spill;
  logic [    COUNT_W-1:0]                 base;
  logic [    COUNT_W-1:0]                 count_next;
  logic [STACK_CELLS-1:0][VOQ_CELL_W-1:0] stack_next;

  logic                                   ram_req;
  logic                                   ram_we;
  logic [WORD_ADDR_W-1:0]                 ram_addr;
  logic [FREE_WORD_W-1:0]                 ram_wdata;
  logic                                   ram_rvalid;
  logic [FREE_WORD_W-1:0]                 ram_rdata;
  logic                                   ram_rd_sbe;
  logic [WORD_ADDR_W-1:0]                 ram_rd_addr;
  logic                                   ram_rd_dbe;
  logic [WORD_ADDR_W-1:0]                 scrub_addr;

  // allocation comes from the stack, then from cells never used since reset
  assign from_stack = count_q != '0;
  assign pop_ok = from_stack || !fresh_q[VOQ_CELL_W];
  assign pop_cell = from_stack ? stack_q[count_q-1'b1] : fresh_q[VOQ_CELL_W-1:0];
  assign take = pop && pop_ok;
  assign push_room = count_q < COUNT_W'(ROOM_LEVEL);
  assign free_cells = free_q;

  // spill the four bottom entries, fill four on top
  assign fill_back = ram_rvalid && fill_busy_q && !reinit;
  assign spill = count_q >= COUNT_W'(SPILL_LEVEL) && !fill_busy_q && sp_q != SP_W'(FREE_WORDS) &&
      !reinit;
  assign fill_issue = count_q <= COUNT_W'(FILL_LEVEL) && sp_q != '0 && !fill_busy_q && !reinit;

  always_comb begin
    logic [COUNT_W:0] level;
    logic [COUNT_W:0] index;

    base = count_q - COUNT_W'(take && from_stack);
    level = (COUNT_W + 1)'(base) + (COUNT_W + 1)'(push) +
        ((fill_back && !ram_rd_dbe) ? (COUNT_W + 1)'(FREE_WORD_CELLS) : '0);
    count_next = COUNT_W'(level - (spill ? (COUNT_W + 1)'(FREE_WORD_CELLS) : '0));

    for (int k = 0; k < STACK_CELLS; k++) begin
      index = (COUNT_W + 1)'(k) + (spill ? (COUNT_W + 1)'(FREE_WORD_CELLS) : '0);
      stack_next[k] = '0;
      if (index < (COUNT_W + 1)'(base)) begin
        stack_next[k] = stack_q[index[COUNT_W-1:0]];
      end else if (push && index == (COUNT_W + 1)'(base)) begin
        stack_next[k] = push_cell;
      end else begin
        for (int w = 0; w < FREE_WORD_CELLS; w++) begin
          if (index == (COUNT_W + 1)'(base) + (COUNT_W + 1)'(push) + (COUNT_W + 1)'(w)) begin
            stack_next[k] = ram_rdata[w*VOQ_CELL_W+:VOQ_CELL_W];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    stack_q <= stack_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      count_q     <= '0;
      sp_q        <= '0;
      fresh_q     <= '0;
      fill_busy_q <= 1'b0;
      free_q      <= (VOQ_CELL_W + 1)'(VOQ_CELLS);
    end else begin
      count_q <= count_next;
      if (take && !from_stack) fresh_q <= fresh_q + 1'b1;
      if (spill) sp_q <= sp_q + 1'b1;
      else if (fill_issue) sp_q <= sp_q - 1'b1;
      if (fill_issue) fill_busy_q <= 1'b1;
      else if (fill_back) fill_busy_q <= 1'b0;

      // an uncorrectable word loses its four cells rather than risk handing one out twice
      free_q <= free_q + (VOQ_CELL_W + 1)'(push) - (VOQ_CELL_W + 1)'(take) -
          ((fill_back && ram_rd_dbe) ? (VOQ_CELL_W + 1)'(FREE_WORD_CELLS) : '0);
    end
  end

  assign dbe = fill_back && ram_rd_dbe;

  // free list memory
  assign ram_req = spill || fill_issue;
  assign ram_we = spill;
  assign ram_addr = spill ? WORD_ADDR_W'(sp_q) : WORD_ADDR_W'(sp_q - 1'b1);
  assign ram_wdata = FREE_WORD_W'(stack_q[FREE_WORD_CELLS-1:0]);

  wk_ecc_ram #(
      .WORDS (FREE_WORDS),
      .DATA_W(FREE_WORD_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .we        (ram_we),
      .addr      (ram_addr),
      .wdata     (ram_wdata),
      .rvalid    (ram_rvalid),
      .rdata     (ram_rdata),
      .rd_sbe    (ram_rd_sbe),
      .rd_dbe    (ram_rd_dbe),
      .rd_addr   (ram_rd_addr),
      .scrub_req (scrub.req),
      .scrub_ack (scrub.ack),
      .scrub_addr(scrub_addr),
      .scrub_sbe (scrub.sbe),
      .scrub_dbe (scrub.dbe),
      .init_done (scrub.init_done)
  );

  assign scrub.addr = VOQ_CELL_W'(scrub_addr);
  assign scrub.rd_sbe = ram_rvalid && ram_rd_sbe;
  assign scrub.rd_dbe = ram_rvalid && ram_rd_dbe;
  assign scrub.rd_addr = VOQ_CELL_W'(ram_rd_addr);

endmodule
