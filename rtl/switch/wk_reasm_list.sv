module wk_reasm_list
  import wk_pkg::*;
#(
    parameter  int QUEUES  = 1,
    localparam int QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic reinit,

    // phase 0: the cells of a grant arrive, phase 0 and 1: each joins its context's chain
    input  logic                   alloc,
    input  logic                   alloc_second,
    output logic [POOL_CELL_W-1:0] free_head,
    output logic [POOL_CELL_W-1:0] free_second,
    output logic [  POOL_CELL_W:0] free_count,
    input  logic                   chain_valid,
    input  logic [POOL_CELL_W-1:0] chain_tail,
    input  logic [POOL_CELL_W-1:0] chain_cell,

    // phase 1 and 2: a completed unit is released or discarded
    input logic                   release_valid,
    input logic [    QUEUE_W-1:0] release_queue,
    input logic [POOL_CELL_W-1:0] release_first,
    input logic [POOL_CELL_W-1:0] release_last,
    input logic                   discard_valid,
    input logic [POOL_CELL_W-1:0] discard_first,
    input logic [POOL_CELL_W-1:0] discard_last,
    input logic [  POOL_CELL_W:0] discard_cells,

    // phase 2: the reader takes the head cell of a queue, or the head cell and the one after it
    input logic                   take_valid,
    input logic                   take_two,
    input logic [    QUEUE_W-1:0] take_queue,
    input logic [POOL_CELL_W-1:0] take_cell,
    input logic [POOL_CELL_W-1:0] take_last,

    // phase 3: a chain is dropped
    input logic                   drop_valid,
    input logic [POOL_CELL_W-1:0] drop_first,
    input logic [POOL_CELL_W-1:0] drop_last,
    input logic [  POOL_CELL_W:0] drop_cells,

    output logic [QUEUES-1:0][POOL_CELL_W-1:0] queue_head,
    output logic [QUEUES-1:0]                  queue_valid,
    output logic [QUEUES-1:0][POOL_CELL_W-1:0] queue_next,
    output logic [QUEUES-1:0]                  queue_more,
    output logic [QUEUES-1:0][POOL_CELL_W-1:0] queue_tail,

    // containment scan of the held cells
    input  logic [POOL_CELL_W-1:0] walk_cell,
    output logic [POOL_CELL_W-1:0] walk_next,

    output logic collision
);

  typedef struct packed {
    logic                   valid;
    logic [POOL_CELL_W-1:0] first;
    logic [POOL_CELL_W-1:0] last;
    logic [POOL_CELL_W:0]   cells;
  } chain_t;

  // next-cell links, two writes and two chained reads per cycle
  logic   [ POOL_CELLS-1:0][POOL_CELL_W-1:0] link_q;
  logic   [POOL_CELL_W-1:0]                  free_tail_q;
  logic   [     QUEUES-1:0][POOL_CELL_W-1:0] queue_tail_q;

  logic   [            1:0]                  link_we;
  logic   [            1:0][POOL_CELL_W-1:0] link_addr;
  logic   [            1:0][POOL_CELL_W-1:0] link_data;
  logic   [POOL_CELL_W-1:0]                  read_addr;
  logic   [POOL_CELL_W-1:0]                  read_data;
  logic   [POOL_CELL_W-1:0]                  read_next;
  logic   [POOL_CELL_W-1:0]                  take_next;

  // chains returned to the free list, a taken cell together with a discarded unit
  chain_t [            1:0]                  give;
  logic                                      queue_link;

  always_comb begin
    give = '0;
    if (take_valid) begin
      give[0] = '{
          valid: 1'b1,
          first: take_cell,
          last: take_last,
          cells: (POOL_CELL_W + 1)'(take_two) + 1'b1
      };
    end else if (drop_valid)
      give[0] = '{valid: 1'b1, first: drop_first, last: drop_last, cells: drop_cells};
    if (discard_valid) begin
      give[1] = '{valid: 1'b1, first: discard_first, last: discard_last, cells: discard_cells};
    end
    if (!give[0].valid) begin
      give[0] = give[1];
      give[1] = '0;
    end
  end

  assign collision = (release_valid && discard_valid) || (take_valid && drop_valid) ||
      (chain_valid && (take_valid || drop_valid)) || (alloc_second && !alloc) ||
      (alloc && give[0].valid);

  // a release into a queue that the taken cell leaves empty starts the queue afresh
  assign queue_link = release_valid && queue_valid[release_queue] &&
      !(take_valid && take_queue == release_queue && take_last == queue_tail_q[release_queue]);

  // Port 0 takes a chain, a queue link or the join of two returned chains, and
  // port 1 the free-list tail or a queue link beside a chain.
  always_comb begin
    link_we   = '0;
    link_addr = '0;
    link_data = '0;
    if (chain_valid) begin
      link_we[0]   = 1'b1;
      link_addr[0] = chain_tail;
      link_data[0] = chain_cell;
    end else if (queue_link) begin
      link_we[0]   = 1'b1;
      link_addr[0] = queue_tail_q[release_queue];
      link_data[0] = release_first;
    end else if (give[1].valid) begin
      link_we[0]   = 1'b1;
      link_addr[0] = give[0].last;
      link_data[0] = give[1].first;
    end
    if (chain_valid && queue_link) begin
      link_we[1]   = 1'b1;
      link_addr[1] = queue_tail_q[release_queue];
      link_data[1] = release_first;
    end else if (give[0].valid) begin
      link_we[1]   = free_count != '0;
      link_addr[1] = free_tail_q;
      link_data[1] = give[0].first;
    end
  end

  assign read_addr   = free_head;
  assign read_data   = link_q[read_addr];
  assign read_next   = link_q[read_data];
  assign free_second = read_data;
  assign take_next   = link_q[take_last];
  assign walk_next   = link_q[walk_cell];
  assign queue_tail  = queue_tail_q;

  // the cell behind each queue head, for a second read
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_next
    assign queue_next[queue] = link_q[queue_head[queue]];
    assign queue_more[queue] = queue_valid[queue] && queue_head[queue] != queue_tail_q[queue];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      for (int index = 0; index < POOL_CELLS; index++) begin
        link_q[index] <= POOL_CELL_W'(index + 1);
      end
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (link_we[port]) link_q[link_addr[port]] <= link_data[port];
      end
    end
  end

  // free list
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      free_head   <= '0;
      free_tail_q <= POOL_CELL_W'(POOL_CELLS - 1);
      free_count  <= (POOL_CELL_W + 1)'(POOL_CELLS);
    end else if (alloc) begin
      free_head  <= alloc_second ? read_next : read_data;
      free_count <= free_count - (POOL_CELL_W + 1)'(1) - (POOL_CELL_W + 1)'(alloc_second);
    end else if (give[0].valid) begin
      if (free_count == '0) free_head <= give[0].first;
      free_tail_q <= give[1].valid ? give[1].last : give[0].last;
      free_count  <= free_count + give[0].cells + give[1].cells;
    end
  end

  // release queues
  always_ff @(posedge clk) begin
    if (!rst_n || reinit) begin
      queue_head   <= '0;
      queue_tail_q <= '0;
      queue_valid  <= '0;
    end else begin
      if (take_valid) begin
        if (take_last == queue_tail_q[take_queue]) queue_valid[take_queue] <= 1'b0;
        else queue_head[take_queue] <= take_next;
      end
      if (release_valid) begin
        if (!queue_valid[release_queue] || !queue_link) begin
          queue_head[release_queue] <= release_first;
        end
        queue_tail_q[release_queue] <= release_last;
        queue_valid[release_queue]  <= 1'b1;
      end
    end
  end

endmodule
