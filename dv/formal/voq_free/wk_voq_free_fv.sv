module wk_voq_free_fv
  import wk_pkg::*;
  import wk_voq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  reinit,
    input logic                  pop,
    input logic                  push,
    input logic [VOQ_CELL_W-1:0] push_cell,
    input logic [VOQ_CELL_W-1:0] track_cell
);

  logic                  pop_ok;
  logic [VOQ_CELL_W-1:0] pop_cell;
  logic                  push_room;
  logic [  VOQ_CELL_W:0] free_cells;
  logic                  dbe;

  wk_scrub_if scrub ();

  assign scrub.req = 1'b0;

  wk_voq_free u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .reinit    (reinit),
      .pop       (pop),
      .pop_ok    (pop_ok),
      .pop_cell  (pop_cell),
      .push      (push),
      .push_cell (push_cell),
      .push_room (push_room),
      .free_cells(free_cells),
      .dbe       (dbe),
      .scrub     (scrub)
  );

  // reset in the first cycle, one cell followed throughout
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  always_comb assume (track_cell == u_dut.u_ram.track);

  // The store returns only cells it holds, each once, and only while there
  // is room. A reinitialization frees every cell.
  logic                take;
  logic [VOQ_CELL_W:0] held_q;
  logic [VOQ_CELL_W:0] lost_q;
  logic                track_held_q;

  assign take = pop && pop_ok;

  always_comb begin
    if (rst_n && !first && !reinit) begin
      assume (!push || (push_room && held_q != '0));
      assume (!(push && push_cell == track_cell) || track_held_q);
    end
    if (reinit) assume (!push && !pop);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      held_q       <= '0;
      lost_q       <= '0;
      track_held_q <= 1'b0;
    end else begin
      if (dbe) lost_q <= lost_q + (VOQ_CELL_W + 1)'(FREE_WORD_CELLS);
      held_q <= held_q + (VOQ_CELL_W + 1)'(take) - (VOQ_CELL_W + 1)'(push);
      if (take && pop_cell == track_cell) track_held_q <= 1'b1;
      else if (push && push_cell == track_cell) track_held_q <= 1'b0;
    end
  end

  // Places where the followed cell can be free: the stack, the spilled words,
  // a word on its way back, and the cells never handed out since reset.
  localparam int OCC_W = VOQ_CELL_W + 1;

  logic [      OCC_W-1:0] in_stack;
  logic [      OCC_W-1:0] in_memory;
  logic [      OCC_W-1:0] in_flight;
  logic                   in_fresh;
  logic [      OCC_W-1:0] places;
  logic [FREE_WORD_W-1:0] flight_word;
  logic                   flight;

  assign flight = u_dut.fill_busy_q && (u_dut.u_ram.read_pipe_q != '0);
  assign flight_word = u_dut.u_ram.read_pipe_q[0] ? u_dut.u_ram.read_data_q : u_dut.u_ram.rdata;
  assign in_fresh = !u_dut.fresh_q[VOQ_CELL_W] && track_cell >= u_dut.fresh_q[VOQ_CELL_W-1:0];

  always_comb begin
    in_stack  = '0;
    in_memory = '0;
    in_flight = '0;
    for (int k = 0; k < STACK_CELLS; k++) begin
      if (k < int'(u_dut.count_q) && u_dut.stack_q[k] == track_cell) in_stack += 1'b1;
    end
    if (u_dut.u_ram.stored_q && u_dut.u_ram.stored_word_q < u_dut.sp_q) in_memory = 1'b1;
    for (int c = 0; c < FREE_WORD_CELLS; c++) begin
      if (flight && flight_word[c*VOQ_CELL_W+:VOQ_CELL_W] == track_cell) in_flight += 1'b1;
    end
    places = in_stack + in_memory + in_flight + OCC_W'(in_fresh);
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && !first && !reinit) begin
      a_never_twice : assert (!(take && pop_cell == track_cell) || !track_held_q);
      a_free_count : assert (12'(free_cells) + 12'(held_q) + 12'(lost_q) == 12'(VOQ_CELLS));
    end
  end

  // supporting invariants for the induction
  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      a_single_copy : assert (!u_dut.u_ram.duplicate_q);
      a_spill_at_top :
      assert (!(u_dut.ram_req && u_dut.ram_we) || u_dut.ram_addr == u_dut.sp_q[$clog2(
          FREE_WORDS
      )-1:0]);
      a_places : assert (track_held_q ? places == '0 : places <= OCC_W'(1));
      a_stack_size : assert (u_dut.count_q <= STACK_CELLS);
      a_fill_room :
      assert (!u_dut.fill_busy_q || u_dut.count_q <= (u_dut.u_ram.read_pipe_q[1] ? 5'd8 : 5'd7));
      a_stale_read :
      assert (u_dut.fill_busy_q || u_dut.u_ram.read_pipe_q == '0 ||
          (u_dut.u_ram.read_pipe_q == 2'b10 && u_dut.sp_q == '0 && u_dut.count_q == '0 &&
           held_q == '0));
      a_spill_size : assert (u_dut.sp_q <= FREE_WORDS);
      a_flight :
      assert (!u_dut.fill_busy_q || u_dut.u_ram.read_pipe_q == 2'b01 ||
          u_dut.u_ram.read_pipe_q == 2'b10);
      a_free_parts :
      assert (u_dut.free_q == (VOQ_CELL_W + 1)'(u_dut.count_q) +
          (VOQ_CELL_W + 1)'(FREE_WORD_CELLS) * (VOQ_CELL_W + 1)'(u_dut.sp_q) +
          (VOQ_CELL_W + 1)'(VOQ_CELLS) - u_dut.fresh_q +
          (u_dut.fill_busy_q ? (VOQ_CELL_W + 1)'(FREE_WORD_CELLS) : '0));
      a_returned :
      assert ((VOQ_CELL_W + 1)'(u_dut.count_q) +
          (VOQ_CELL_W + 1)'(FREE_WORD_CELLS) * (VOQ_CELL_W + 1)'(u_dut.sp_q) +
          (u_dut.fill_busy_q ? (VOQ_CELL_W + 1)'(FREE_WORD_CELLS) : '0) <= u_dut.fresh_q);
      a_fresh_range : assert (u_dut.fresh_q <= (VOQ_CELL_W + 1)'(VOQ_CELLS));
    end
  end

endmodule
