module wk_reasm_scan
  import wk_pkg::*;
#(
    localparam int COUNT_W = POOL_CELL_W + 3
) (
    input logic clk,
    input logic rst_n,
    input logic reinit,

    // pool bank writes, and double-bit errors found by the bank scrubbers
    input logic [1:0]                  bank_write,
    input logic [1:0][POOL_CELL_W-1:0] bank_cell,
    input logic [1:0]                  scrub_dbe,
    input logic [1:0][POOL_CELL_W-1:0] scrub_cell,

    // step 3 waits, for this output's own port or for the context of one input, and every
    // cell has settled
    input  logic              request,
    input  logic              own,
    input  logic [PORT_W-1:0] step_port,
    input  logic              ready,
    input  logic              force_step,
    output logic              done,

    // release queue and reassembly contexts
    input  logic                                         queue_valid,
    input  logic      [POOL_CELL_W-1:0]                  queue_head,
    input  logic      [POOL_CELL_W-1:0]                  queue_tail,
    input  logic      [  NUM_PORTS-1:0]                  context_busy,
    input  logic      [  NUM_PORTS-1:0][POOL_CELL_W-1:0] context_first,
    input  logic      [  NUM_PORTS-1:0][  POOL_CELL_W:0] context_cells,
    input  wk_class_e [  NUM_PORTS-1:0]                  context_cls,
    output logic      [POOL_CELL_W-1:0]                  walk_cell,
    input  logic      [POOL_CELL_W-1:0]                  walk_next,
    input  logic      [ CELL_BEATS-1:0]                  probe_valid,
    input  logic      [ CELL_BEATS-1:0]                  probe_sop,
    input  logic      [ CELL_BEATS-1:0]                  probe_eop,
    input  wk_class_e                                    probe_cls,
    input  logic                                         open_bad,

    output logic                                walking,
    output logic [NUM_CLASSES-1:0][COUNT_W-1:0] queue_count,
    output logic [NUM_CLASSES-1:0][COUNT_W-1:0] context_count
);

  // A scrub read that raced a functional write reports the word as it was before the write,
  // which is why it must not mark the word. The report comes two cycles after such a write.
  localparam int RACE_CYCLES = 2;

  // words that hold a double-bit error
  logic [1:0][POOL_CELLS-1:0] mark_q;
  logic [1:0][RACE_CYCLES-1:0] recent_q;
  logic [1:0][RACE_CYCLES-1:0][POOL_CELL_W-1:0] recent_cell_q;
  logic [1:0] raced;
  logic marked_any;

  always_comb begin
    raced = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int age = 0; age < RACE_CYCLES; age++) begin
        if (recent_q[bank][age] && recent_cell_q[bank][age] == scrub_cell[bank]) raced[bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        recent_q[bank] <= {recent_q[bank][RACE_CYCLES-2:0], bank_write[bank]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      recent_cell_q[bank] <= {recent_cell_q[bank][RACE_CYCLES-2:0], bank_cell[bank]};
    end
  end

  // a write in the cycle of the report carries new data, so it wins
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      mark_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (scrub_dbe[bank] && !raced[bank]) mark_q[bank][scrub_cell[bank]] <= 1'b1;
        if (bank_write[bank]) mark_q[bank][bank_cell[bank]] <= 1'b0;
      end
    end
  end

  assign marked_any = |mark_q;

  // walk of the release queue, then of each busy context's chain, one cell a cycle
  typedef enum logic [2:0] {
    S_IDLE,
    S_QUEUE,
    S_PICK,
    S_CONTEXT,
    S_DRAIN,
    S_DONE
  } state_e;

  state_e                   state_q;
  logic   [POOL_CELL_W-1:0] cell_q;
  logic   [  POOL_CELL_W:0] left_q;
  logic   [  NUM_PORTS-1:0] ports_q;
  logic   [     PORT_W-1:0] port_q;
  logic                     pick_valid;
  logic   [     PORT_W-1:0] pick_port;

  always_comb begin
    pick_valid = 1'b0;
    pick_port  = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (ports_q[port]) begin
        pick_valid = 1'b1;
        pick_port  = PORT_W'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      state_q <= S_IDLE;
      ports_q <= '0;
    end else if (!request) begin
      state_q <= S_IDLE;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (force_step) begin
            state_q <= S_DONE;
          end else if (ready) begin
            ports_q <= own ? context_busy : context_busy & (NUM_PORTS'(1) << step_port);
            if (!marked_any) state_q <= S_DONE;
            else if (own && queue_valid) state_q <= S_QUEUE;
            else state_q <= S_PICK;
          end
        end
        S_QUEUE: begin
          if (force_step) state_q <= S_DRAIN;
          else if (cell_q == queue_tail) state_q <= S_PICK;
        end
        S_PICK: begin
          if (force_step || !pick_valid) state_q <= S_DRAIN;
          else state_q <= S_CONTEXT;
          ports_q[pick_port] <= 1'b0;
        end
        S_CONTEXT: begin
          if (force_step) state_q <= S_DRAIN;
          else if (left_q <= (POOL_CELL_W + 1)'(1)) state_q <= S_PICK;
        end
        S_DRAIN: state_q <= S_DONE;
        S_DONE:  ;
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_IDLE) begin
      cell_q <= queue_head;
    end else if (state_q == S_PICK) begin
      cell_q <= context_first[pick_port];
      left_q <= context_cells[pick_port];
      port_q <= pick_port;
    end else begin
      cell_q <= walk_next;
      left_q <= left_q - 1'b1;
    end
  end

  assign walk_cell = cell_q;
  assign walking = state_q != S_IDLE && state_q != S_DONE;
  assign done = state_q == S_DONE;

  // cell seen in the last cycle
  typedef struct packed {
    logic                  valid;
    logic                  chain;
    logic                  last;
    wk_class_e             cls;
    logic [CELL_BEATS-1:0] beat_valid;
    logic [CELL_BEATS-1:0] beat_sop;
    logic [CELL_BEATS-1:0] beat_eop;
    logic [1:0]            marked;
  } probe_t;

  probe_t probe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_q <= '0;
    end else begin
      probe_q <= '{
          valid: state_q == S_QUEUE || state_q == S_CONTEXT,
          chain: state_q == S_CONTEXT,
          last: left_q <= (POOL_CELL_W + 1)'(1),
          cls: (state_q == S_CONTEXT) ? context_cls[port_q] : probe_cls,
          beat_valid: probe_valid,
          beat_sop: probe_sop,
          beat_eop: probe_eop,
          marked: {mark_q[1][cell_q], mark_q[0][cell_q]}
      };
    end
  end

  // A released tlp counts when one of its valid beats sits in a marked word. The tail of a
  // tlp whose bad beats were already read is left out, because the reader counts that tlp.
  logic       tainted_q;
  logic       excluded_q;
  logic       chain_tainted_q;
  logic       tainted;
  logic       excluded;
  logic [2:0] found;
  logic       chain_hit;

  always_comb begin
    tainted  = tainted_q;
    excluded = excluded_q;
    found    = '0;
    for (int beat = 0; beat < CELL_BEATS; beat++) begin
      if (probe_q.beat_valid[beat]) begin
        if (probe_q.beat_sop[beat]) begin
          tainted  = probe_q.marked[beat/2];
          excluded = 1'b0;
        end else begin
          tainted = tainted || probe_q.marked[beat/2];
        end
        if (probe_q.beat_eop[beat]) begin
          found    = found + 3'(tainted && !excluded);
          tainted  = 1'b0;
          excluded = 1'b0;
        end
      end
    end
    chain_hit = chain_tainted_q ||
        (|(probe_q.beat_valid & {{2{probe_q.marked[1]}}, {2{probe_q.marked[0]}}}));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      tainted_q       <= 1'b0;
      excluded_q      <= 1'b0;
      chain_tainted_q <= 1'b0;
      queue_count     <= '0;
      context_count   <= '0;
    end else if (state_q == S_IDLE) begin
      tainted_q       <= 1'b0;
      excluded_q      <= open_bad;
      chain_tainted_q <= 1'b0;
      queue_count     <= '0;
      context_count   <= '0;
    end else if (probe_q.valid && !probe_q.chain) begin
      tainted_q <= tainted;
      excluded_q <= excluded;
      queue_count[probe_q.cls] <= queue_count[probe_q.cls] + COUNT_W'(found);
    end else if (probe_q.valid) begin
      chain_tainted_q <= chain_hit && !probe_q.last;
      if (probe_q.last && chain_hit) begin
        context_count[probe_q.cls] <= context_count[probe_q.cls] + 1'b1;
      end
    end
  end

endmodule
