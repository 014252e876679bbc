module wk_peer_table
  import wk_pkg::*;
  import wk_voq_pkg::*;
#(
    parameter  int PORT    = 0,
    parameter  int ENTRIES = 32,
    parameter  int AGE_W   = 24,
    parameter  int LANES   = XBAR_LANES,
    localparam int INDEX_W = $clog2(ENTRIES),
    localparam int COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // first beats of peer requests arriving at output p, one per lane, and their input
    input logic [ LANES-1:0]             enter_valid,
    input logic [ LANES-1:0][BEAT_W-1:0] enter_hdr,
    input logic [PORT_W-1:0]             enter_src,

    // first beats of completions leaving input p across the crossbar
    input logic [LANES-1:0]             leave_valid,
    input logic [LANES-1:0][BEAT_W-1:0] leave_hdr,

    // completions at their verdict in input p, dropped or queued toward keep_dest
    input logic              drop_valid,
    input logic              keep_valid,
    input logic [BEAT_W-1:0] verdict_hdr,
    input logic [PORT_W-1:0] keep_dest,

    // end of a flush of input p's queues toward another port
    input logic              flushed_valid,
    input logic [PORT_W-1:0] flushed_port,

    // grants of input p: first beat, output and lanes, and each beat's ecc verdict
    input logic              leave_start,
    input logic [PORT_W-1:0] leave_dest,
    input logic [ LANES-1:0] leave_cell,
    input logic [ LANES-1:0] leave_uerr,

    // entries reserved at revalidation and returned when their unit completes
    input logic               rsv_valid,
    input logic [COUNT_W-1:0] rsv_count,
    input logic               ret_valid,
    input logic [COUNT_W-1:0] ret_count,
    input logic               rsv_clear,

    // entries neither used nor reserved
    output logic [COUNT_W-1:0] free,

    // ageing on the completion tracker's ticks
    input  logic             tick,
    input  logic [AGE_W-1:0] age_limit,
    output logic             aged_valid,
    output logic [     15:0] aged_requester,
    output logic [      7:0] aged_tag,

    // flush of each root port, which orphans the entries of its earlier requests
    input logic [NUM_ROOT_PORTS-1:0] requester_reset,

    // ido completion enable of each requester's port
    input logic [NUM_ROOT_PORTS-1:0] ido_cpl_en,

    // unsupported request completions for every entry, while answer is held
    input  logic         answer,
    output logic         answer_done,
           wk_tlp_if.src cpl_out,
    output logic         answer_dropped,

    output logic overflow
);

  typedef struct packed {
    logic [BEAT_W-1:0] cpl;
    logic [PORT_W-1:0] src;
    logic [AGE_W-1:0]  stamp;
  } entry_t;

  logic   [ENTRIES-1:0] valid_q;
  logic   [ENTRIES-1:0] orphan_q;
  entry_t [ENTRIES-1:0] entry_q;
  logic   [COUNT_W-1:0] used_q;
  logic   [COUNT_W-1:0] reserved_q;
  logic   [  AGE_W-1:0] now_q;

  // free slots for arriving requests, the lowest for lane 0 and the highest for lane 1
  logic                 low_found;
  logic   [INDEX_W-1:0] low_slot;
  logic   [INDEX_W-1:0] high_slot;

  always_comb begin
    low_found = 1'b0;
    low_slot  = '0;
    high_slot = '0;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        low_found = 1'b1;
        low_slot  = INDEX_W'(index);
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (!valid_q[index]) high_slot = INDEX_W'(index);
    end
  end

  logic [LANES-1:0]              enter_go;
  logic [LANES-1:0][INDEX_W-1:0] slot;

  if (LANES == 1) begin : g_one_lane
    assign slot[0] = low_slot;
    assign enter_go[0] = enter_valid[0] && low_found;
  end else begin : g_two_lanes
    assign slot[0] = low_slot;
    assign slot[1] = high_slot;
    assign enter_go[0] = enter_valid[0] && low_found;
    assign enter_go[1] = enter_valid[1] && low_found && (!enter_valid[0] || high_slot != low_slot);
  end

  assign overflow = |(enter_valid & ~enter_go);

  // byte count of a completion, with 0 as 4096, and the payload bytes it carries
  function automatic logic [12:0] cpl_count(input logic [BEAT_W-1:0] hdr);
    return {cpl_byte_count(hdr) == '0, cpl_byte_count(hdr)};
  endfunction

  function automatic logic [12:0] cpl_bytes(input logic [BEAT_W-1:0] hdr);
    logic [10:0] dwords;
    dwords = {tlp_length(hdr) == '0, tlp_length(hdr)};
    return {dwords, 2'b00} - 13'(cpl_lower_address(hdr) & 7'h03);
  endfunction

  // an error status, no data or the last bytes end the request
  function automatic logic cpl_ends_request(input logic [BEAT_W-1:0] hdr);
    return cpl_status(hdr) != CPL_SC || tlp_fmt(hdr) != FMT_3DW_DATA ||
        cpl_bytes(hdr) >= cpl_count(hdr);
  endfunction

  // Completions registered before the match. One that leaves bytes to come
  // carries the byte count and lower address of the rest of its request.
  logic [LANES-1:0]                   leave_q;
  logic [LANES-1:0][            23:0] leave_key_q;
  logic [LANES-1:0][     CELLS_W-1:0] leave_cells_q;
  logic [LANES-1:0]                   leave_final_q;
  logic [LANES-1:0][BYTE_COUNT_W-1:0] leave_count_q;
  logic [LANES-1:0][             6:0] leave_lower_q;
  logic [LANES-1:0]                   leave_final;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_leave
    logic [2:0] format;
    logic [12:0] count;
    logic [12:0] bytes;
    logic [10:0] dwords;
    logic [12:0] size;
    logic [BYTE_COUNT_W-1:0] rest;
    logic [6:0] lower;

    assign count = cpl_count(leave_hdr[lane]);
    assign dwords = {tlp_length(leave_hdr[lane]) == '0, tlp_length(leave_hdr[lane])};
    assign bytes = cpl_bytes(leave_hdr[lane]);
    assign format = tlp_fmt(leave_hdr[lane]);
    assign leave_final[lane] = cpl_ends_request(leave_hdr[lane]);

    // header, payload and digest, in cells
    assign size = 13'd12 + ((format == FMT_3DW_DATA) ? {dwords, 2'b00} : 13'd0) + (tlp_td(
        leave_hdr[lane]
    ) ? 13'd4 : 13'd0);

    assign rest = BYTE_COUNT_W'(count - bytes);
    assign lower = cpl_lower_address(leave_hdr[lane]) + 7'(bytes);

    always_ff @(posedge clk) begin
      if (!rst_n) leave_q[lane] <= 1'b0;
      else leave_q[lane] <= leave_valid[lane];
      leave_key_q[lane]   <= {cpl_requester_id(leave_hdr[lane]), cpl_tag(leave_hdr[lane])};
      leave_cells_q[lane] <= CELLS_W'((size + 13'(CELL_BYTES - 1)) >> $clog2(CELL_BYTES));
      leave_final_q[lane] <= leave_final[lane];
      leave_count_q[lane] <= rest;
      leave_lower_q[lane] <= lower;
    end
  end

  // final completions at their verdict and flush ends, registered before the match
  logic              drop_q;
  logic              keep_q;
  logic [      23:0] verdict_key_q;
  logic [PORT_W-1:0] keep_dest_q;
  logic              flushed_q;
  logic [PORT_W-1:0] flushed_port_q;
  logic              verdict_final;

  assign verdict_final = cpl_ends_request(verdict_hdr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q    <= 1'b0;
      keep_q    <= 1'b0;
      flushed_q <= 1'b0;
    end else begin
      drop_q    <= drop_valid && verdict_final;
      keep_q    <= keep_valid && verdict_final;
      flushed_q <= flushed_valid;
    end
    verdict_key_q  <= {cpl_requester_id(verdict_hdr), cpl_tag(verdict_hdr)};
    keep_dest_q    <= keep_dest;
    flushed_port_q <= flushed_port;
  end

  logic [ENTRIES-1:0]                   closing_q;
  logic [ENTRIES-1:0]                   progress_q;
  logic [ENTRIES-1:0]                   single_hit;
  logic [ENTRIES-1:0]                   single_final;
  logic [ENTRIES-1:0][BYTE_COUNT_W-1:0] single_count;
  logic [ENTRIES-1:0][             6:0] single_lower;
  logic [ENTRIES-1:0]                   long_match;
  logic [ENTRIES-1:0]                   drop_hit;
  logic [ENTRIES-1:0]                   keep_hit;
  logic                                 long_hit;
  logic [INDEX_W-1:0]                   long_index;
  logic                                 long_lane;
  logic                                 long_final;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_match
    logic [23:0] key;

    assign key = {entry_q[index].cpl[71:64], entry_q[index].cpl[79:72], entry_q[index].cpl[87:80]};

    // An entry whose final completion is already crossing takes no second
    // one. Of two one-cell completions in a grant, lane 1 carries the later.
    always_comb begin
      single_hit[index]   = 1'b0;
      single_final[index] = 1'b0;
      single_count[index] = '0;
      single_lower[index] = '0;
      long_match[index]   = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (leave_q[lane] && valid_q[index] && !closing_q[index] && key == leave_key_q[lane]) begin
          if (leave_cells_q[lane] == CELLS_W'(1)) begin
            single_hit[index] = 1'b1;
            if (leave_final_q[lane]) single_final[index] = 1'b1;
            single_count[index] = leave_count_q[lane];
            single_lower[index] = leave_lower_q[lane];
          end else begin
            long_match[index] = 1'b1;
          end
        end
      end
    end

    assign drop_hit[index] = drop_q && valid_q[index] && !closing_q[index] && !answer &&
        key == verdict_key_q;
    assign keep_hit[index] = keep_q && valid_q[index] && key == verdict_key_q;
  end

  // A completion of more than one cell starts on a cell boundary and never
  // shares its cells, so at most one starts per grant.
  always_comb begin
    long_hit   = 1'b0;
    long_index = '0;
    long_lane  = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (long_match[index]) begin
        long_hit   = 1'b1;
        long_index = INDEX_W'(index);
      end
    end
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (leave_q[lane] && leave_cells_q[lane] != CELLS_W'(1)) long_lane = 1'(lane);
    end
    long_final = leave_final_q[long_lane];
  end

  // grant beats of input p
  logic [       1:0] beat_q;
  logic [PORT_W-1:0] grant_dest_q;
  logic [ LANES-1:0] grant_cell_q;
  logic [ LANES-1:0] uerr_q;
  logic              in_grant;
  logic [       1:0] beat;
  logic [PORT_W-1:0] grant_dest;
  logic [ LANES-1:0] grant_cell;

  assign in_grant   = leave_start || beat_q != 2'd0;
  assign beat       = leave_start ? 2'd0 : beat_q;
  assign grant_dest = leave_start ? leave_dest : grant_dest_q;
  assign grant_cell = leave_start ? leave_cell : grant_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= 2'd0;
      uerr_q <= '0;
    end else begin
      beat_q <= in_grant ? beat + 2'd1 : 2'd0;
      uerr_q <= in_grant ? leave_uerr : '0;
    end
    grant_dest_q <= grant_dest;
    grant_cell_q <= grant_cell;
  end

  // The cells of a long completion after its first grant, kept per output
  // because input p interleaves grants to different outputs.
  logic [NUM_PORTS-1:0]                   track_q;
  logic [NUM_PORTS-1:0][     INDEX_W-1:0] track_index_q;
  logic [NUM_PORTS-1:0][     CELLS_W-1:0] track_left_q;
  logic [NUM_PORTS-1:0]                   track_bad_q;
  logic [NUM_PORTS-1:0]                   track_final_q;
  logic [NUM_PORTS-1:0][BYTE_COUNT_W-1:0] track_count_q;
  logic [NUM_PORTS-1:0][             6:0] track_lower_q;
  logic [    LANES-1:0]                   take_lanes;
  logic [  CELLS_W-1:0]                   take_cells;
  logic [  CELLS_W-1:0]                   start_cells;
  logic [    LANES-1:0]                   start_lanes;

  // the lanes of a grant that a tracked completion still owns, lane 0 first
  always_comb begin
    logic [CELLS_W-1:0] owned;

    owned = track_left_q[leave_dest];
    take_lanes = '0;
    take_cells = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (leave_cell[lane] && take_cells < owned) begin
        take_lanes[lane] = 1'b1;
        take_cells += CELLS_W'(1);
      end
    end
  end

  // the first grant of a long completion owns its lanes from the header on
  always_comb begin
    start_lanes = '0;
    start_cells = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (grant_cell[lane] && 1'(lane) >= long_lane) begin
        start_lanes[lane] = 1'b1;
        start_cells += CELLS_W'(1);
      end
    end
  end

  // the grant with the last cell, checked on all of its beats before the entry goes
  logic                    finish_q;
  logic [     INDEX_W-1:0] finish_index_q;
  logic [       LANES-1:0] finish_lanes_q;
  logic                    finish_bad_q;
  logic                    finish_final_q;
  logic [BYTE_COUNT_W-1:0] finish_count_q;
  logic [             6:0] finish_lower_q;
  logic                    finish_bad;
  logic                    finish_end;
  logic                    start_now;
  logic                    start_ends;
  logic                    track_ends;

  assign start_now  = long_hit && in_grant && !answer;
  assign start_ends = start_now && start_cells >= leave_cells_q[long_lane];
  assign track_ends = leave_start && track_q[leave_dest] && take_cells >= track_left_q[leave_dest];
  assign finish_bad = finish_bad_q || |(leave_uerr & finish_lanes_q);
  assign finish_end = finish_q && in_grant && beat == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n || answer) begin
      track_q  <= '0;
      finish_q <= 1'b0;
    end else begin
      if (finish_end) finish_q <= 1'b0;
      if (track_ends || start_ends) finish_q <= 1'b1;

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (track_ends && leave_dest == PORT_W'(port)) track_q[port] <= 1'b0;
        if (start_now && !start_ends && grant_dest == PORT_W'(port)) track_q[port] <= 1'b1;
        if (flushed_q && flushed_port_q == PORT_W'(port)) track_q[port] <= 1'b0;
      end
    end
  end

  // lanes of the current grant that a tracked completion owns
  logic [LANES-1:0] own_q;

  always_ff @(posedge clk) begin
    if (leave_start) own_q <= (track_q[leave_dest] && !track_ends) ? take_lanes : '0;
    else if (start_now && !start_ends) own_q <= start_lanes;

    if (leave_start && track_q[leave_dest]) begin
      track_left_q[leave_dest] <= track_left_q[leave_dest] - take_cells;
      track_bad_q[leave_dest]  <= track_bad_q[leave_dest] || |(leave_uerr & take_lanes);
    end else if (start_now && !start_ends) begin
      track_index_q[grant_dest] <= long_index;
      track_left_q[grant_dest]  <= leave_cells_q[long_lane] - start_cells;
      track_bad_q[grant_dest]   <= |((leave_uerr | uerr_q) & start_lanes);
      track_final_q[grant_dest] <= long_final;
      track_count_q[grant_dest] <= leave_count_q[long_lane];
      track_lower_q[grant_dest] <= leave_lower_q[long_lane];
    end else if (in_grant && track_q[grant_dest]) begin
      track_bad_q[grant_dest] <= track_bad_q[grant_dest] || |(leave_uerr & own_q);
    end

    if (track_ends) begin
      finish_index_q <= track_index_q[leave_dest];
      finish_lanes_q <= take_lanes;
      finish_bad_q   <= track_bad_q[leave_dest] || |(leave_uerr & take_lanes);
      finish_final_q <= track_final_q[leave_dest];
      finish_count_q <= track_count_q[leave_dest];
      finish_lower_q <= track_lower_q[leave_dest];
    end else if (start_ends) begin
      finish_index_q <= long_index;
      finish_lanes_q <= start_lanes;
      finish_bad_q   <= |((leave_uerr | uerr_q) & start_lanes);
      finish_final_q <= long_final;
      finish_count_q <= leave_count_q[long_lane];
      finish_lower_q <= leave_lower_q[long_lane];
    end else if (finish_q) begin
      finish_bad_q <= finish_bad;
    end
  end

  // ageing sweep, one entry a cycle
  logic [ENTRIES-1:0] final_hit;

  assign final_hit = single_final | drop_hit | (long_final ? long_match : '0);

  logic [INDEX_W-1:0] sweep_q;
  logic [  AGE_W-1:0] age;
  logic               aged;

  // a limit of zero turns ageing off, and an entry that its completion frees is not logged
  assign age = now_q - entry_q[sweep_q].stamp;
  assign aged = valid_q[sweep_q] && !closing_q[sweep_q] && age_limit != '0 &&
      age >= age_limit && !answer && !final_hit[sweep_q];

  // answers, visiting the entries in order
  typedef enum logic [1:0] {
    ANSWER_IDLE,
    ANSWER_SCAN,
    ANSWER_DONE
  } answer_e;

  answer_e               answer_q;
  logic    [INDEX_W-1:0] answer_index_q;
  logic                  answer_take;
  logic                  answer_last;

  assign answer_last = answer_index_q == INDEX_W'(ENTRIES - 1);
  assign answer_take = answer_q == ANSWER_SCAN && valid_q[answer_index_q] &&
      (orphan_q[answer_index_q] || cpl_out.ready);
  assign answer_done = answer_q == ANSWER_DONE && answer;
  assign answer_dropped = answer_q == ANSWER_SCAN && valid_q[answer_index_q] &&
      orphan_q[answer_index_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q       <= ANSWER_IDLE;
      answer_index_q <= '0;
    end else begin
      unique case (answer_q)
        ANSWER_IDLE: begin
          answer_index_q <= '0;
          if (answer) answer_q <= ANSWER_SCAN;
        end
        ANSWER_SCAN: begin
          if (!answer) begin
            answer_q <= ANSWER_IDLE;
          end else if (!valid_q[answer_index_q] || answer_take) begin
            answer_index_q <= answer_index_q + 1'b1;
            if (answer_last) answer_q <= ANSWER_DONE;
          end
        end
        ANSWER_DONE: if (!answer) answer_q <= ANSWER_IDLE;
        default: answer_q <= ANSWER_IDLE;
      endcase
    end
  end

  logic answer_ido_en;

  always_comb begin
    answer_ido_en = 1'b0;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      if (entry_q[answer_index_q].src == PORT_W'(port)) answer_ido_en = ido_cpl_en[port];
    end
  end

  // the entry keeps the request's ido, and the enable is applied as the completion is made
  always_comb begin
    cpl_out.valid = answer_q == ANSWER_SCAN && valid_q[answer_index_q] && !orphan_q[answer_index_q];
    cpl_out.data = entry_q[answer_index_q].cpl;
    cpl_out.data[10] = entry_q[answer_index_q].cpl[10] && answer_ido_en;
    cpl_out.sop = 1'b1;
    cpl_out.eop = 1'b1;
    cpl_out.nbytes = NBYTES_W'(UR_BYTES);
    cpl_out.good = 1'b1;
    cpl_out.nullify = 1'b0;
    cpl_out.meta = '0;
    cpl_out.meta.dest = entry_q[answer_index_q].src;
    cpl_out.meta.cls = CLS_CPL;
    cpl_out.meta.order_id = port_id(PORT);
    cpl_out.meta.split = MPS_128;
    cpl_out.meta.src = PORT_W'(PORT);
  end

  // A final completion queued in input p toward a port that is then flushed
  // is discarded there, so its entry goes with the flush's end.
  logic [ENTRIES-1:0]             pending_q;
  logic [ENTRIES-1:0][PORT_W-1:0] pending_dest_q;
  logic [ENTRIES-1:0]             cut;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_cut
    assign cut[index] = flushed_q && pending_q[index] && pending_dest_q[index] == flushed_port_q;
  end

  // entries
  logic [ENTRIES-1:0] cleared;

  logic finish_ok;

  assign finish_ok = finish_end && !finish_bad;

  always_comb begin
    cleared = single_final | drop_hit | cut;
    if (finish_ok && finish_final_q) cleared[finish_index_q] = 1'b1;
    if (aged) cleared[sweep_q] = 1'b1;
    if (answer_take) cleared[answer_index_q] = 1'b1;
    cleared &= valid_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= '0;
      closing_q  <= '0;
      progress_q <= '0;
    end else begin
      valid_q    <= valid_q & ~cleared;
      closing_q  <= closing_q & ~cleared;
      progress_q <= progress_q & ~cleared;
      if (finish_end) closing_q[finish_index_q] <= 1'b0;
      if (start_now && long_final) closing_q[long_index] <= 1'b1;
      if (start_now && !long_final) progress_q[long_index] <= 1'b1;
      if (flushed_q && track_q[flushed_port_q]) closing_q[track_index_q[flushed_port_q]] <= 1'b0;
      if (answer) closing_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (enter_go[lane]) begin
          valid_q[slot[lane]]    <= 1'b1;
          closing_q[slot[lane]]  <= 1'b0;
          progress_q[slot[lane]] <= 1'b0;
        end
      end
    end
  end

  // A completion that leaves bytes to come updates its entry once it has
  // crossed whole, and only while the entry still holds the same request.
  // The last cell of a long completion can share its grant with a later
  // one-cell completion that is matched first, so the smaller count wins.
  logic [ENTRIES-1:0]                   update;
  logic [ENTRIES-1:0][BYTE_COUNT_W-1:0] update_count;
  logic [ENTRIES-1:0][             6:0] update_lower;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_update
    logic [BYTE_COUNT_W-1:0] held;
    logic                    offered;

    assign held = {entry_q[index].cpl[51:48], entry_q[index].cpl[63:56]};
    assign offered = (single_hit[index] && !single_final[index]) ||
        (finish_ok && !finish_final_q && progress_q[index] && finish_index_q == INDEX_W'(index));
    assign update_count[index] = single_hit[index] ? single_count[index] : finish_count_q;
    assign update_lower[index] = single_hit[index] ? single_lower[index] : finish_lower_q;
    assign update[index] = offered && valid_q[index] && !cleared[index] &&
        ({held == '0, held} > {1'b0, update_count[index]});
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < ENTRIES; index++) begin
      if (update[index]) begin
        entry_q[index].cpl[51:48] <= update_count[index][11:8];
        entry_q[index].cpl[63:56] <= update_count[index][7:0];
        entry_q[index].cpl[94:88] <= update_lower[index];
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (enter_go[lane]) begin
        entry_q[slot[lane]].cpl   <= ur_completion(enter_hdr[lane], PORT_W'(PORT), 1'b1);
        entry_q[slot[lane]].src   <= enter_src;
        entry_q[slot[lane]].stamp <= now_q;
      end
    end
  end

  // The answer of an entry whose requester's port has reset since would reach
  // the new link as an unexpected completion, so such an entry is marked and
  // freed without one. The mark waits a cycle on the registered level.
  logic [NUM_ROOT_PORTS-1:0] requester_reset_q;
  logic [       ENTRIES-1:0] stale;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_stale
    always_comb begin
      stale[index] = 1'b0;
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        if (requester_reset_q[port] && entry_q[index].src == PORT_W'(port)) stale[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requester_reset_q <= '0;
      orphan_q          <= '0;
    end else begin
      requester_reset_q <= requester_reset;
      orphan_q          <= (orphan_q | stale) & valid_q & ~cleared;
      for (int lane = 0; lane < LANES; lane++) begin
        if (enter_go[lane]) begin
          orphan_q[slot[lane]] <= 1'b0;
          for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
            if (requester_reset_q[port] && enter_src == PORT_W'(port)) orphan_q[slot[lane]] <= 1'b1;
          end
        end
      end
    end
  end

  // Input p's own flush loses its queued completions, whose requests are then
  // answered, so no mark is kept while its level is high.
  always_ff @(posedge clk) begin
    if (!rst_n || requester_reset_q[PORT]) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q & valid_q & ~cleared;
      for (int index = 0; index < ENTRIES; index++) begin
        if (keep_hit[index] && !cleared[index]) pending_q[index] <= 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (enter_go[lane]) pending_q[slot[lane]] <= 1'b0;
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (keep_hit[index]) pending_dest_q[index] <= keep_dest_q;
    end
  end

  // counts, with entries written but not yet returned counted twice
  logic [COUNT_W-1:0] freed;
  logic [COUNT_W-1:0] used_next;
  logic [COUNT_W-1:0] reserved_next;

  always_comb begin
    freed = '0;
    for (int index = 0; index < ENTRIES; index++) freed += COUNT_W'(cleared[index]);
    used_next = used_q - freed;
    for (int lane = 0; lane < LANES; lane++) used_next += COUNT_W'(enter_go[lane]);
    reserved_next = rsv_clear ? '0 : reserved_q + (rsv_valid ? rsv_count : '0) -
        (ret_valid ? ret_count : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q     <= '0;
      reserved_q <= '0;
      free       <= COUNT_W'(ENTRIES);
      now_q      <= '0;
      sweep_q    <= '0;
    end else begin
      used_q <= used_next;
      reserved_q <= reserved_next;
      free <= ({1'b0, used_next} + {1'b0, reserved_next} > (COUNT_W + 1)'(ENTRIES)) ? '0 :
          COUNT_W'(ENTRIES) - used_next - reserved_next;
      if (tick) now_q <= now_q + 1'b1;
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // aged entry, for the log
  always_ff @(posedge clk) begin
    if (!rst_n) aged_valid <= 1'b0;
    else aged_valid <= aged;
    aged_requester <= {entry_q[sweep_q].cpl[71:64], entry_q[sweep_q].cpl[79:72]};
    aged_tag       <= entry_q[sweep_q].cpl[87:80];
  end

endmodule
