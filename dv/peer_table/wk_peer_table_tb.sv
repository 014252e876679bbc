module wk_peer_table_tb;
  import wk_pkg::*;
  import wk_peer_table_model_pkg::*;

  localparam int PORT = 5;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // an aged entry is found by the sweep within one pass of the table
  localparam int AGE_SLACK = ENTRIES + 2;

  logic                                    clk;
  logic                                    rst_n;
  longint                                  cycle;
  longint                                  ticks;
  int                                      errors;
  string                                   test_name;

  logic   [               1:0]             enter_valid;
  logic   [               1:0][BEAT_W-1:0] enter_hdr;
  logic   [        PORT_W-1:0]             enter_src;
  logic   [               1:0]             leave_valid;
  logic   [               1:0][BEAT_W-1:0] leave_hdr;
  logic                                    leave_start;
  logic   [        PORT_W-1:0]             leave_dest;
  logic   [               1:0]             leave_cell;
  logic   [               1:0]             leave_uerr;
  logic                                    rsv_valid;
  logic   [       COUNT_W-1:0]             rsv_count;
  logic                                    ret_valid;
  logic   [       COUNT_W-1:0]             ret_count;
  logic                                    rsv_clear;
  logic   [       COUNT_W-1:0]             free;
  logic                                    tick;
  logic   [              23:0]             age_limit;
  logic                                    aged_valid;
  logic   [              15:0]             aged_requester;
  logic   [               7:0]             aged_tag;
  logic   [NUM_ROOT_PORTS-1:0]             requester_reset;
  logic   [NUM_ROOT_PORTS-1:0]             ido_cpl_en;
  logic                                    drop_valid;
  logic                                    keep_valid;
  logic   [        BEAT_W-1:0]             verdict_hdr;
  logic   [        PORT_W-1:0]             keep_dest;
  logic                                    flushed_valid;
  logic   [        PORT_W-1:0]             flushed_port;
  logic                                    answer;
  logic                                    answer_done;
  logic                                    answer_dropped;
  logic                                    overflow;
  int                                      ready_percent;

  wk_tlp_if cpl_out ();

  wk_peer_table #(
      .PORT(PORT)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_valid    (enter_valid),
      .enter_hdr      (enter_hdr),
      .enter_src      (enter_src),
      .leave_valid    (leave_valid),
      .leave_hdr      (leave_hdr),
      .drop_valid     (drop_valid),
      .keep_valid     (keep_valid),
      .verdict_hdr    (verdict_hdr),
      .keep_dest      (keep_dest),
      .flushed_valid  (flushed_valid),
      .flushed_port   (flushed_port),
      .leave_start    (leave_start),
      .leave_dest     (leave_dest),
      .leave_cell     (leave_cell),
      .leave_uerr     (leave_uerr),
      .rsv_valid      (rsv_valid),
      .rsv_count      (rsv_count),
      .ret_valid      (ret_valid),
      .ret_count      (ret_count),
      .rsv_clear      (rsv_clear),
      .free           (free),
      .tick           (tick),
      .age_limit      (age_limit),
      .aged_valid     (aged_valid),
      .aged_requester (aged_requester),
      .aged_tag       (aged_tag),
      .requester_reset(requester_reset),
      .ido_cpl_en     (ido_cpl_en),
      .answer         (answer),
      .answer_done    (answer_done),
      .cpl_out        (cpl_out),
      .answer_dropped (answer_dropped),
      .overflow       (overflow)
  );

  `include "wk_peer_table_chk_bind.svh"

  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired in %s", test_name);
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  peer_model model;
  request_t  enter_request[2];

  // a cell leaving input p, with the header of a completion at one beat or a
  // continuation of a long completion
  typedef struct {
    int                sop_beat;
    logic [BEAT_W-1:0] hdr;
    logic [3:0]        uerr;
    bit                last;
    bit                bad;
    int                requester;
    int                tag;
  } cell_t;

  // stimulus queued for the next falling edge, one of each kind per cycle
  request_t enter_queue[$];
  cell_t cell_queue[NUM_PORTS][$];
  cell_t grant_cells[$];
  int grant_beat;
  int grant_dest;
  bit stop_leaving;

  // the last beat of a grant that ends a long completion, for the model
  logic expect_finish;
  logic expect_bad;
  int expect_requester;
  int expect_tag;
  logic [BEAT_W-1:0] expect_hdr;

  // Completions at their verdict in input p, one a cycle, dropped or queued
  // toward an output. Drops go first.
  typedef struct {
    logic [BEAT_W-1:0] hdr;
    int                dest;
  } keep_t;

  logic [BEAT_W-1:0] drop_queue[$];
  keep_t keep_queue[$];

  // the end of a flush of input p's queues toward one output
  int flush_request;
  int rsv_queue[$];
  int ret_queue[$];
  int tick_every;

  always @(negedge clk) begin
    #1;
    enter_valid = '0;
    leave_valid = '0;
    rsv_valid = 1'b0;
    ret_valid = 1'b0;
    tick = tick_every > 0 && cycle % tick_every == 0;
    cpl_out.ready = $urandom_range(99) < ready_percent;

    // the two lanes of one cell carry requests of one input, and lane 1 may go alone
    if (rst_n && enter_queue.size() > 0) begin
      automatic int lane = $urandom_range(3) == 0;
      for (int k = 0; k < 2 && lane < 2; k++) begin
        if (enter_queue.size() > 0 && (k == 0 || enter_queue[0].src == int'(enter_src))) begin
          automatic request_t request = enter_queue.pop_front();
          enter_request[lane] = request;
          enter_valid[lane] = 1'b1;
          enter_hdr[lane] = request_beat(request);
          enter_src = PORT_W'(request.src);
          lane++;
        end
      end
    end
    drive_grant();
    drop_valid  = 1'b0;
    keep_valid  = 1'b0;
    verdict_hdr = '0;
    keep_dest   = '0;
    if (rst_n && drop_queue.size() > 0) begin
      drop_valid  = 1'b1;
      verdict_hdr = drop_queue.pop_front();
    end else if (rst_n && keep_queue.size() > 0) begin
      automatic keep_t kept = keep_queue.pop_front();
      keep_valid  = 1'b1;
      verdict_hdr = kept.hdr;
      keep_dest   = PORT_W'(kept.dest);
    end
    flushed_valid = rst_n && flush_request >= 0;
    flushed_port  = PORT_W'(flush_request);
    flush_request = -1;
    if (rst_n && rsv_queue.size() > 0) begin
      rsv_valid = 1'b1;
      rsv_count = COUNT_W'(rsv_queue.pop_front());
    end
    if (rst_n && ret_queue.size() > 0) begin
      ret_valid = 1'b1;
      ret_count = COUNT_W'(ret_queue.pop_front());
    end
  end

  // Grants of one or two cells of one output, four beats each, with idle
  // cycles between them. Lane 0 carries the first cell.
  function automatic void drive_grant();
    int dests[$];
    leave_valid = '0;
    leave_start = 1'b0;
    leave_cell = '0;
    leave_uerr = '0;
    leave_hdr = '0;
    expect_finish = 1'b0;
    if (!rst_n) begin
      grant_beat = -1;
      return;
    end
    if (grant_beat < 0 && !stop_leaving && $urandom_range(2) != 0) begin
      for (int d = 0; d < NUM_PORTS; d++) if (cell_queue[d].size() > 0) dests.push_back(d);
      if (dests.size() > 0) begin
        grant_dest = dests[$urandom_range(dests.size()-1)];
        grant_cells.delete();
        grant_cells.push_back(cell_queue[grant_dest].pop_front());
        if (cell_queue[grant_dest].size() > 0 && $urandom_range(1)) begin
          grant_cells.push_back(cell_queue[grant_dest].pop_front());
        end
        grant_beat = 0;
      end
    end
    if (grant_beat < 0) return;
    leave_start = grant_beat == 0;
    leave_dest  = PORT_W'(grant_dest);
    foreach (grant_cells[lane]) begin
      leave_cell[lane] = 1'b1;
      leave_uerr[lane] = grant_cells[lane].uerr[grant_beat];
      leave_hdr[lane]  = {$urandom, $urandom, $urandom, $urandom};
      if (grant_cells[lane].sop_beat == grant_beat) begin
        leave_hdr[lane]   = grant_cells[lane].hdr;
        leave_valid[lane] = !leave_uerr[lane];
      end
      if (grant_beat == 3 && grant_cells[lane].last) begin
        expect_finish = 1'b1;
        expect_bad = grant_cells[lane].bad;
        expect_requester = grant_cells[lane].requester;
        expect_tag = grant_cells[lane].tag;
        expect_hdr = grant_cells[lane].hdr;
      end
    end
    grant_beat = (grant_beat == 3) ? -1 : grant_beat + 1;
  endfunction

  function automatic bit leaving_idle();
    for (int d = 0; d < NUM_PORTS; d++) if (cell_queue[d].size() > 0) return 0;
    if (drop_queue.size() > 0 || keep_queue.size() > 0) return 0;
    return grant_beat < 0;
  endfunction

  function automatic int cells_of(logic [BEAT_W-1:0] beat);
    int dwords = int'({beat[17:16], beat[31:24]});
    int size = 12 + 4 * int'(beat[23]);
    if (dwords == 0) dwords = 1024;
    if (beat[7:5] == FMT_3DW_DATA) size += 4 * dwords;
    return (size + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // model, updated at the edge in the order the specification gives
  typedef struct {
    longint            at;
    int                requester;
    int                tag;
    logic [BEAT_W-1:0] hdr;
  } pending_leave_t;

  pending_leave_t leaving[$];
  longint flushed_at;
  int flushed_out;
  int used_due[longint];
  int reserved_due[longint];
  longint ticks_prev;
  logic [NUM_ROOT_PORTS-1:0] reset_prev;

  function automatic bit final_completion(logic [BEAT_W-1:0] beat);
    int status = int'(beat[55:53]);
    int dwords = int'({beat[17:16], beat[31:24]});
    int count = int'({beat[51:48], beat[63:56]});
    int lower = int'(beat[94:88]);
    if (count == 0) count = 4096;
    if (beat[7:5] != FMT_3DW_DATA || status != int'(CPL_SC)) return 1;
    if (dwords == 0) dwords = 1024;
    return 4 * dwords - lower % 4 >= count;
  endfunction

  // Byte Count and Lower Address of what a completion leaves to come, from
  // the completion rules of the Base Specification
  function automatic void rest_of(logic [BEAT_W-1:0] beat, output int count, output int lower);
    int dwords = int'({beat[17:16], beat[31:24]});
    int bytes;
    count = int'({beat[51:48], beat[63:56]});
    lower = int'(beat[94:88]);
    if (count == 0) count = 4096;
    if (dwords == 0) dwords = 1024;
    bytes = 4 * dwords - lower % 4;
    count -= bytes;
    lower = (lower + bytes) % 128;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model = new();
      leaving.delete();
      flushed_at = -1;
      used_due.delete();
      reserved_due.delete();
      ticks = 0;
      ticks_prev = 0;
      reset_prev = '0;
    end else begin
      // a completion takes its entry in the cycle after it leaves
      while (leaving.size() > 0 && leaving[0].at + 1 <= cycle) begin
        int index;
        automatic pending_leave_t done = leaving.pop_front();
        index = model.find(done.requester, done.tag);
        if (index >= 0 && !model.entries[index].closing) begin
          if (!final_completion(done.hdr)) begin
            rest_of(done.hdr, model.entries[index].count_left, model.entries[index].lower_left);
            model.updates++;
          end else begin
            if (model.orphaned(index, cycle)) model.orphan_finals++;
            model.entries.delete(index);
            model.finals++;
          end
        end
      end

      // The end of a flush toward an output frees the entries of the final
      // completions queued toward it, in the cycle after it, and a long
      // completion cut there stops closing its entry.
      if (flushed_at >= 0 && flushed_at + 1 <= cycle) begin
        for (int k = model.entries.size() - 1; k >= 0; k--) begin
          if (model.entries[k].pending && model.entries[k].pending_dest == flushed_out) begin
            model.entries.delete(k);
            model.cuts++;
          end else if (model.entries[k].closing && model.entries[k].request.src == flushed_out) begin
            model.entries[k].closing = 0;
          end
        end
        flushed_at = -1;
      end
      if (flushed_valid) begin
        flushed_at  = cycle;
        flushed_out = int'(flushed_port);
      end

      // a long completion takes its entry at the last beat of the grant with its last cell,
      // unless one of its beats was flagged
      if (expect_finish && !final_completion(expect_hdr)) begin
        automatic int index = model.find(expect_requester, expect_tag);
        if (index >= 0 && !expect_bad) begin
          rest_of(expect_hdr, model.entries[index].count_left, model.entries[index].lower_left);
          model.updates++;
        end
      end else if (expect_finish) begin
        automatic int index = model.find(expect_requester, expect_tag);
        if (index >= 0 && model.entries[index].closing) begin
          if (expect_bad) begin
            model.entries[index].closing = 0;
            model.entries[index].due = 0;
          end else begin
            if (model.orphaned(index, cycle)) model.orphan_finals++;
            model.entries.delete(index);
            model.finals++;
          end
        end
      end

      if (overflow) fail("request entered with the table full");

      // an aged entry left the table in the cycle expected_answers its report
      if (aged_valid) begin
        automatic int index = model.find(int'(aged_requester), int'(aged_tag));
        if (index < 0) begin
          fail($sformatf("aged entry %h/%h not in the table", aged_requester, aged_tag));
        end else begin
          if (ticks_prev - model.entries[index].stamp < longint'(age_limit)) begin
            fail($sformatf(
                 "entry %h/%h aged after %0d ticks, limit %0d",
                 aged_requester,
                 aged_tag,
                 ticks_prev - model.entries[index].stamp,
                 age_limit
                 ));
          end
          if (model.orphaned(index, cycle)) model.orphan_aged++;
          model.entries.delete(index);
          model.aged++;
          if (used_due.exists(cycle)) used_due[cycle]--;
        end
      end
      if (age_limit != 0 && !answer) begin
        foreach (model.entries[k]) begin
          if (ticks - model.entries[k].stamp >= longint'(age_limit) && !model.entries[k].closing) begin
            if (model.entries[k].due == 0) model.entries[k].due = cycle;
            if (cycle - model.entries[k].due > AGE_SLACK) begin
              fail($sformatf(
                   "entry %h/%h not aged %0d cycles after its limit",
                   model.entries[k].request.requester,
                   model.entries[k].request.tag,
                   cycle - model.entries[k].due
                   ));
              model.entries[k].due = cycle;
            end
          end
        end
      end

      // free shows the counts of the cycle expected_answers
      if (used_due.exists(cycle)) begin
        automatic int left = ENTRIES - used_due[cycle] - reserved_due[cycle];
        if (left < 0) left = 0;
        if (int'(free) != left) begin
          fail($sformatf(
               "free %0d, expected %0d (%0d used, %0d reserved)",
               free,
               left,
               used_due[cycle],
               reserved_due[cycle]
               ));
        end
        used_due.delete(cycle);
        reserved_due.delete(cycle);
      end

      if (cpl_out.valid && cpl_out.ready) begin
        automatic logic [BEAT_W-1:0] beat = cpl_out.data;
        automatic int index = model.find(int'({beat[71:64], beat[79:72]}), int'(beat[87:80]));
        if (!cpl_out.sop || !cpl_out.eop || cpl_out.nbytes != NBYTES_W'(12) ||
            cpl_out.meta.cls != CLS_CPL) begin
          fail("answer is not a one-beat completion of 12 bytes");
        end
        if (index < 0) begin
          fail($sformatf("answer for %h/%h, which has no entry", beat[79:64], beat[87:80]));
        end else begin
          automatic request_t request = model.entries[index].request;
          automatic logic [BEAT_W-1:0] want = ur_beat(request, PORT, ido_cpl_en[request.src]);
          if (model.entries[index].count_left >= 0) begin
            {want[51:48], want[63:56]} = 12'(model.entries[index].count_left);
            want[94:88] = 7'(model.entries[index].lower_left);
          end
          if (beat[10]) model.ido_answers++;
          if (beat[95:0] !== want[95:0]) begin
            fail($sformatf("answer %h, expected %h", beat[95:0], want[95:0]));
          end
          if (model.orphaned(index, cycle)) begin
            fail(
                $sformatf(
                "answer for %h/%h, whose requester's port has reset since", beat[79:64], beat[87:80]
                ));
          end
          if (int'(cpl_out.meta.dest) != model.entries[index].request.src) begin
            fail($sformatf(
                 "answer routed to %0d, requester behind %0d",
                 cpl_out.meta.dest,
                 model.entries[index].request.src
                 ));
          end
          model.entries.delete(index);
          model.answered++;
        end
      end

      // an orphaned entry is freed by the answers without a completion, and counted
      if (answer_dropped) begin
        automatic int index = model.find_orphan(cycle);
        if (cpl_out.valid) fail("entry dropped while a completion is offered");
        if (index < 0) begin
          fail("entry dropped without a completion, none orphaned");
        end else begin
          model.entries.delete(index);
          model.dropped++;
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (leave_valid[lane]) begin
          automatic int requester = int'({leave_hdr[lane][71:64], leave_hdr[lane][79:72]});
          automatic int tag = int'(leave_hdr[lane][87:80]);
          automatic int index = model.find(requester, tag);
          if (cells_of(leave_hdr[lane]) == 1) begin
            leaving.push_back('{cycle, requester, tag, leave_hdr[lane]});
          end else if (index >= 0 && !answer && final_completion(leave_hdr[lane])) begin
            model.entries[index].closing = 1;
          end
        end
      end
      // a final completion dropped at its verdict frees its entry as one that leaves
      if (drop_valid && final_completion(verdict_hdr) && !answer) begin
        leaving.push_back('{cycle, int'({verdict_hdr[71:64], verdict_hdr[79:72]}),
                          int'(verdict_hdr[87:80]), verdict_hdr});
        model.drops++;
      end
      // a final completion queued in input p marks its entry with its output
      if (keep_valid && final_completion(verdict_hdr)) begin
        automatic
        int
        index = model.find(
        int'({
          verdict_hdr[71:64], verdict_hdr[79:72]
        })
        ,
        int'(verdict_hdr[87:80])
        );
        if (index >= 0) begin
          model.entries[index].pending = 1;
          model.entries[index].pending_dest = int'(keep_dest);
        end
      end
      // input p's own flush loses what it queued, and the requests are answered
      if (requester_reset[PORT]) begin
        foreach (model.entries[k]) model.entries[k].pending = 0;
      end
      // The level of each requester is registered once, and the mark once
      // more, except for an entry written while the registered level is high.
      foreach (model.entries[k]) begin
        if (requester_reset[model.entries[k].request.src] && model.entries[k].orphan_at < 0) begin
          model.entries[k].orphan_at = cycle + 2;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (enter_valid[lane]) begin
          automatic int src = enter_request[lane].src;
          automatic longint orphan_at = -1;
          if (reset_prev[src]) orphan_at = cycle + 1;
          else if (requester_reset[src]) orphan_at = cycle + 2;
          if (model.used() >= ENTRIES) fail("bench entered more requests than entries");
          model.entries.push_back('{request: enter_request[lane], stamp: ticks, entered: cycle,
                                  due: 0, closing: 0, orphan_at: orphan_at, count_left: -1,
                                  lower_left: -1, pending: 0, pending_dest: 0});
        end
      end
      reset_prev = requester_reset;
      if (rsv_valid) model.reserved += int'(rsv_count);
      if (ret_valid) model.reserved -= int'(ret_count);
      if (rsv_clear) model.reserved = 0;
      ticks_prev = ticks;
      if (tick) ticks++;
      used_due[cycle+1] = model.used();
      reserved_due[cycle+1] = model.reserved;
    end
  end

  int next_tag;

  function automatic request_t random_request(int src);
    request_t r;
    int kind = $urandom_range(2);
    r.mem_read = kind == 0;
    r.write = kind == 2;
    r.four_dw = r.mem_read && $urandom_range(3) == 0;
    r.length = r.mem_read ? $urandom_range(0, 1023) : 1;
    r.first_be = $urandom_range(15);
    r.last_be = (r.length == 1) ? 0 : $urandom_range(1, 15);
    r.address = {$urandom, $urandom};
    if (!r.four_dw) r.address = r.address & 64'hFFFF_FFFF;
    r.tc   = $urandom_range(7);
    r.attr = $urandom_range(7);
    r.src  = src;
    do begin
      r.requester = $urandom_range(16'hFFFF);
      r.tag = $urandom_range(255);
    end while (model.has_key(
        r.requester, r.tag
    ) || pending_key(
        r.requester, r.tag
    ) || key_in_flight(
        r.requester, r.tag
    ));
    return r;
  endfunction

  // requests queued but not yet entered
  request_t queued[$];

  function automatic bit pending_key(int requester, int tag);
    foreach (queued[k]) if (queued[k].requester == requester && queued[k].tag == tag) return 1;
    return 0;
  endfunction

  // a unit of up to four requests: reserve, enter and return, as revalidation and reassembly do
  task automatic send_unit(int count, int from = -1);
    request_t batch[$];
    int src = (from < 0) ? $urandom_range(NUM_ROOT_PORTS - 1) : from;
    while (int'(free) < count) @(negedge clk);
    rsv_queue.push_back(count);
    @(negedge clk);
    for (int k = 0; k < count; k++) begin
      request_t r = random_request(src);
      queued.push_back(r);
      batch.push_back(r);
    end
    foreach (batch[k]) enter_queue.push_back(batch[k]);
    while (enter_queue.size() > 0) @(negedge clk);
    @(negedge clk);
    queued.delete();
    ret_queue.push_back(count);
    @(negedge clk);
  endtask

  function automatic bit key_in_flight(int requester, int tag);
    for (int d = 0; d < NUM_PORTS; d++) begin
      foreach (cell_queue[d][k]) begin
        if (cell_queue[d][k].requester == requester && cell_queue[d][k].tag == tag) return 1;
      end
    end
    foreach (grant_cells[k]) begin
      if (grant_beat >= 0 && grant_cells[k].requester == requester && grant_cells[k].tag == tag) begin
        return 1;
      end
    end
    foreach (drop_queue[k]) begin
      if ({drop_queue[k][71:64], drop_queue[k][79:72]} == 16'(requester) &&
          drop_queue[k][87:80] == 8'(tag)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // input p reports most completions as queued at their verdict before they leave
  bit keep_some;

  function automatic void queue_short(int dest, logic [BEAT_W-1:0] hdr);
    cell_t piece;
    if (keep_some && $urandom_range(1)) keep_queue.push_back('{hdr, dest});
    piece.sop_beat = $urandom_range(3);
    piece.hdr = hdr;
    piece.uerr = '0;
    piece.last = 0;
    piece.bad = 0;
    piece.requester = int'({hdr[71:64], hdr[79:72]});
    piece.tag = int'(hdr[87:80]);
    cell_queue[dest].push_back(piece);
  endfunction

  // a final completion of two to nine cells, with a flagged beat after its header when bad
  function automatic void queue_long(int dest, int requester, int tag, bit bad);
    logic [BEAT_W-1:0] hdr;
    int dwords;
    do begin
      dwords = $urandom_range(1, 128);
      hdr = cpl_beat(requester, tag, int'(CPL_SC), dwords, 4 * dwords, 0);
      hdr[23] = 1'($urandom_range(1));
    end while (cells_of(
        hdr
    ) < 2);
    queue_cells(dest, hdr, bad);
  endfunction

  // Byte Count and Lower Address that the entry's answer should carry now
  function automatic void expected_rest(int index, output int count, output int lower);
    logic [BEAT_W-1:0] want = ur_beat(model.entries[index].request, PORT, 1'b0);
    count = int'({want[51:48], want[63:56]});
    lower = int'(want[94:88]);
    if (count == 0) count = 4096;
    if (model.entries[index].count_left >= 0) begin
      count = model.entries[index].count_left;
      lower = model.entries[index].lower_left;
    end
  endfunction

  // A successful completion that leaves bytes of the request to come, in
  // one cell or several. Returns 0 when the request has too few bytes left.
  function automatic bit queue_part(int index, bit bad);
    request_t r = model.entries[index].request;
    logic [BEAT_W-1:0] hdr;
    int count;
    int lower;
    int most;
    int dwords;
    expected_rest(index, count, lower);
    if (count <= 4) return 0;
    most = (count + lower % 4 - 1) / 4;
    if (most > 128) most = 128;
    dwords = $urandom_range(1, most);
    hdr = cpl_beat(r.requester, r.tag, int'(CPL_SC), dwords, count, lower);
    if (cells_of(hdr) == 1) queue_short(r.src, hdr);
    else queue_cells(r.src, hdr, bad);
    return 1;
  endfunction

  function automatic void queue_cells(int dest, logic [BEAT_W-1:0] hdr, bit bad);
    int cells = cells_of(hdr);
    int requester = int'({hdr[71:64], hdr[79:72]});
    int tag = int'(hdr[87:80]);
    int flagged = $urandom_range(1, 4 * cells - 1);
    if (keep_some && $urandom_range(1)) keep_queue.push_back('{hdr, dest});
    for (int k = 0; k < cells; k++) begin
      cell_t piece;
      piece.sop_beat = (k == 0) ? 0 : -1;
      piece.hdr = hdr;
      piece.uerr = '0;
      if (bad && flagged / 4 == k) piece.uerr[flagged%4] = 1'b1;
      piece.last = k == cells - 1;
      piece.bad = bad;
      piece.requester = requester;
      piece.tag = tag;
      cell_queue[dest].push_back(piece);
    end
  endfunction

  task automatic complete_some(int percent);
    foreach (model.entries[k]) begin
      request_t r = model.entries[k].request;
      if (model.entries[k].closing || key_in_flight(r.requester, r.tag)) continue;
      if ($urandom_range(99) < percent) begin
        case ($urandom_range(
            6
        ))
          0: queue_short(r.src, cpl_beat(r.requester, r.tag, int'(CPL_UR), 0, 4, 0));
          1: queue_short(r.src, cpl_beat(r.requester, r.tag, int'(CPL_SC), 0, 4, 0));
          // the last bytes of a read
          2: queue_short(r.src, cpl_beat(r.requester, r.tag, int'(CPL_SC), 4, 16, 0));
          // a completion that leaves bytes to come updates its entry and frees nothing
          3: begin
            if (!queue_part(k, $urandom_range(3) == 0)) begin
              queue_short(r.src, cpl_beat(r.requester, r.tag, int'(CPL_SC), 0, 4, 0));
            end
          end
          // the last bytes of a read in several cells, interleaved with grants to other outputs
          4: queue_long(r.src, r.requester, r.tag, 0);
          // a final completion that input p drops at its verdict
          5: drop_queue.push_back(cpl_beat(r.requester, r.tag, int'(CPL_UR), 0, 4, 0));
          default: queue_long(r.src, r.requester, r.tag, $urandom_range(3) == 0);
        endcase
      end
    end
    // a completion for no entry
    queue_short($urandom_range(NUM_PORTS - 1), cpl_beat(16'hBEEF, 7, int'(CPL_SC), 0, 4, 0));
  endtask

  task automatic wait_leaving();
    while (!leaving_idle()) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    enter_queue.delete();
    for (int d = 0; d < NUM_PORTS; d++) cell_queue[d].delete();
    stop_leaving = 0;
    rsv_queue.delete();
    ret_queue.delete();
    queued.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain_answers();
    int expected_answers;
    int answered_before = model.answered;
    int dropped_before = model.dropped;
    if (!stop_leaving) wait_leaving();
    expected_answers = model.used();
    answer = 1'b1;
    while (!answer_done) @(negedge clk);
    @(negedge clk);
    answer = 1'b0;
    @(negedge clk);
    if (model.used() != 0) fail($sformatf("%0d entries left after the answers", model.used()));
    $display("%0d entries answered, %0d with a completion and %0d without", expected_answers,
             model.answered - answered_before, model.dropped - dropped_before);
  endtask

  // the table fills to 32 entries through reservations, never overflows, and frees by completion
  task automatic test_fill();
    for (int k = 0; k < 8; k++) send_unit(4);
    repeat (4) @(negedge clk);
    if (free != 0 || model.used() != ENTRIES) fail($sformatf("full table shows %0d free", free));
    complete_some(60);
    wait_leaving();
    if (model.finals == 0) fail("no entry freed by its final completion");
    while (model.used() > 0) begin
      complete_some(100);
      wait_leaving();
    end
    if (free != ENTRIES) fail($sformatf("empty table shows %0d free", free));
  endtask

  // entries older than the limit leave without a completion, younger ones stay
  task automatic test_age();
    tick_every = 3;
    age_limit  = 24'd40;
    for (int round = 0; round < 30; round++) begin
      send_unit($urandom_range(1, 4));
      repeat ($urandom_range(1, 30)) @(negedge clk);
    end
    repeat (400) @(negedge clk);
    if (model.aged == 0 || model.used() != 0) fail("entries not aged out");
    age_limit = '0;
    send_unit(3);
    repeat (1000) @(negedge clk);
    if (model.used() != 3) fail("ageing not off with a limit of zero");
    drain_answers();
  endtask

  // containment answers every entry with an unsupported request completion
  task automatic test_answer();
    ready_percent = 40;
    for (int k = 0; k < 7; k++) send_unit($urandom_range(1, 4));
    complete_some(30);
    repeat (10) @(negedge clk);
    drain_answers();
    if (free != ENTRIES) fail("table not empty after the answers");
    for (int k = 0; k < 3; k++) send_unit(2);
    drain_answers();
  endtask

  // random mix of reservations, entries, completions and ticks, with a clear
  task automatic test_random();
    tick_every = 5;
    age_limit = 24'd300;
    ready_percent = 70;
    for (int round = 0; round < 300; round++) begin
      send_unit($urandom_range(1, 4));
      if ($urandom_range(3) == 0) complete_some(40);
      if ($urandom_range(20) == 0) begin
        while (int'(free) < 2) @(negedge clk);
        rsv_queue.push_back(2);
        repeat (3) @(negedge clk);
        rsv_clear = 1'b1;
        @(negedge clk);
        rsv_clear = 1'b0;
      end
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
    drain_answers();
    if (model.finals == 0 || model.aged == 0) fail("random run missed an outcome");
  endtask

  // Input p stops in the middle of long final completions, as its reinitialization
  // leaves them, and their requests are answered. Then the table works on as before.
  task automatic test_long_cut();
    int finals_before;
    int cut_count = 0;
    ready_percent = 60;
    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < 6; k++) send_unit($urandom_range(1, 4));
      foreach (model.entries[k]) begin
        request_t r = model.entries[k].request;
        if (!model.entries[k].closing && !key_in_flight(r.requester, r.tag)) begin
          queue_long(r.src, r.requester, r.tag, 0);
        end
      end
      while (model.entries.size() > 0 && !model.entries[0].closing) @(negedge clk);
      repeat ($urandom_range(0, 12)) @(negedge clk);
      stop_leaving = 1;
      while (grant_beat >= 0) @(negedge clk);
      for (int d = 0; d < NUM_PORTS; d++) cell_queue[d].delete();
      repeat (4) @(negedge clk);
      finals_before = model.finals;
      foreach (model.entries[k]) begin
        if (model.entries[k].closing) cut_count++;
      end
      drain_answers();
      stop_leaving = 0;
      if (model.finals != finals_before) fail("a completion freed an entry during the answers");
    end
    if (model.finals == 0) fail("no long completion ended before the cut");
    if (cut_count == 0) fail("no long completion was cut");
    $display("%0d long completions cut and answered", cut_count);
    for (int k = 0; k < 5; k++) send_unit(4);
    complete_some(100);
    wait_leaving();
    drain_answers();
  endtask

  // random requester levels, one flipped about every 30 cycles
  bit toggle_levels;

  always @(negedge clk) begin
    if (toggle_levels && $urandom_range(29) == 0) begin
      automatic int port = $urandom_range(NUM_ROOT_PORTS - 1);
      requester_reset[port] = !requester_reset[port];
    end
  end

  // a requester port other than the one given
  function automatic int other_port(int port);
    return (port + $urandom_range(1, NUM_ROOT_PORTS - 1)) % NUM_ROOT_PORTS;
  endfunction

  task automatic pulse_reset(int port, int cycles);
    requester_reset[port] = 1'b1;
    repeat (cycles) @(negedge clk);
    requester_reset[port] = 1'b0;
  endtask

  // Entries of a requester whose port resets while they are held are freed
  // by the answers without a completion and counted, the others still get
  // their completion, and the table is empty afterwards.
  task automatic test_orphan_answer();
    int first;
    int second;
    int third;
    int expect_dropped;
    ready_percent = 50;
    for (int round = 0; round < 4; round++) begin
      first  = $urandom_range(NUM_ROOT_PORTS - 1);
      second = other_port(first);
      third  = other_port(first);
      while (third == second) third = other_port(first);
      for (int k = 0; k < 6; k++) send_unit($urandom_range(1, 4), (k < 2) ? first : -1);
      send_unit(2, second);
      send_unit(1, third);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      expect_dropped = model.count_src(first);
      pulse_reset(first, $urandom_range(1, 200));
      if (round % 2 == 1) begin
        expect_dropped += model.count_src(second);
        pulse_reset(second, 1);
      end
      repeat ($urandom_range(2, 10)) @(negedge clk);
      if (model.used() == expect_dropped) fail("no entry of another requester held");
      begin
        int answered_before = model.answered;
        int dropped_before = model.dropped;
        int held = model.used();
        drain_answers();
        if (model.dropped - dropped_before != expect_dropped) begin
          fail($sformatf(
               "%0d entries dropped, %0d of reset requesters",
               model.dropped - dropped_before,
               expect_dropped
               ));
        end
        if (model.answered - answered_before != held - expect_dropped) begin
          fail($sformatf(
               "%0d completions for %0d entries of other requesters",
               model.answered - answered_before,
               held - expect_dropped
               ));
        end
      end
      if (free != ENTRIES) fail("table not empty after the answers");
    end
  endtask

  // Requests entered while their requester's level is high are orphaned,
  // and those entered after it falls are not. The level falls at a random
  // cycle around the arrivals, where the model decides each entry.
  task automatic test_orphan_enter();
    int port;
    int held_high;
    ready_percent = 70;
    for (int round = 0; round < 12; round++) begin
      port = $urandom_range(NUM_ROOT_PORTS - 1);
      requester_reset[port] = 1'b1;
      repeat (2) @(negedge clk);
      send_unit(4, port);
      send_unit(2, other_port(port));
      held_high = model.count_src(port);
      fork
        send_unit($urandom_range(1, 4), port);
        begin
          repeat ($urandom_range(0, 6)) @(negedge clk);
          requester_reset[port] = 1'b0;
        end
      join
      repeat (3) @(negedge clk);
      send_unit(3, port);
      begin
        int dropped_before = model.dropped;
        drain_answers();
        if (model.dropped - dropped_before < held_high) begin
          fail($sformatf(
               "%0d entries dropped, %0d entered while the level was high",
               model.dropped - dropped_before,
               held_high
               ));
        end
        if (model.dropped - dropped_before > held_high + 4) begin
          fail("entries entered after the level fell were dropped");
        end
      end
    end
  endtask

  // orphaned entries are still freed by their final completions, short and long
  task automatic test_orphan_complete();
    int port;
    ready_percent = 60;
    for (int round = 0; round < 6; round++) begin
      port = $urandom_range(NUM_ROOT_PORTS - 1);
      for (int k = 0; k < 5; k++) send_unit($urandom_range(1, 4), (k < 3) ? port : -1);
      pulse_reset(port, $urandom_range(1, 30));
      repeat (3) @(negedge clk);
      complete_some(70);
      wait_leaving();
      drain_answers();
    end
    if (model.orphan_finals == 0) fail("no orphaned entry freed by its completion");
    if (model.dropped == 0) fail("no orphaned entry left for the answers");
    $display("%0d orphaned entries freed by their completions", model.orphan_finals);
  endtask

  // orphaned entries age out like any other, and are logged
  task automatic test_orphan_age();
    int port;
    tick_every = 3;
    age_limit  = 24'd40;
    for (int round = 0; round < 20; round++) begin
      port = $urandom_range(NUM_ROOT_PORTS - 1);
      send_unit($urandom_range(1, 4), port);
      if ($urandom_range(1)) pulse_reset(port, $urandom_range(1, 10));
      repeat ($urandom_range(1, 30)) @(negedge clk);
    end
    repeat (400) @(negedge clk);
    if (model.used() != 0) fail("entries not aged out");
    if (model.orphan_aged == 0) fail("no orphaned entry aged out");
    if (model.dropped != 0) fail("an entry was dropped outside the answers");
    $display("%0d orphaned entries aged out", model.orphan_aged);
  endtask

  // Random units, completions, ageing and answers, with the levels of random
  // requesters rising and falling at any cycle, during the answers too.
  task automatic test_orphan_random();
    tick_every = 5;
    age_limit = 24'd300;
    ready_percent = 60;
    toggle_levels = 1;
    for (int round = 0; round < 400; round++) begin
      send_unit($urandom_range(1, 4));
      if ($urandom_range(3) == 0) complete_some(40);
      if ($urandom_range(40) == 0) drain_answers();
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
    drain_answers();
    toggle_levels   = 0;
    requester_reset = '0;
    if (model.dropped == 0 || model.answered == 0 || model.orphan_finals == 0) begin
      fail("random run missed an outcome");
    end
  endtask

  // one request entered alone from the given port, for the directed tests
  task automatic send_one(request_t r);
    while (int'(free) < 1) @(negedge clk);
    rsv_queue.push_back(1);
    @(negedge clk);
    queued.push_back(r);
    enter_queue.push_back(r);
    while (enter_queue.size() > 0) @(negedge clk);
    @(negedge clk);
    queued.delete();
    ret_queue.push_back(1);
    @(negedge clk);
  endtask

  // The requester's port of eight requests goes down and stays down, and
  // input p drops their final completions at the verdict. Each frees its
  // entry, a completion with bytes to come frees nothing, all 32 requests
  // of another port then enter, and every request is counted once.
  task automatic test_drop_free();
    request_t r;
    int held;
    age_limit = '0;
    for (int k = 0; k < 2; k++) send_unit(4, 2);
    repeat (5) @(negedge clk);
    requester_reset[2] = 1'b1;
    repeat (20) @(negedge clk);
    r = random_request(3);
    r.mem_read = 1;
    r.write = 0;
    r.length = 16;
    r.first_be = 4'hF;
    r.last_be = 4'hF;
    send_one(r);
    drop_queue.push_back(cpl_beat(r.requester, r.tag, int'(CPL_SC), 4, 64, 0));
    foreach (model.entries[k]) begin
      request_t e = model.entries[k].request;
      if (e.src != 2) continue;
      case (k % 3)
        0: drop_queue.push_back(cpl_beat(e.requester, e.tag, int'(CPL_UR), 0, 4, 0));
        1: drop_queue.push_back(cpl_beat(e.requester, e.tag, int'(CPL_SC), 0, 4, 0));
        default: drop_queue.push_back(cpl_beat(e.requester, e.tag, int'(CPL_SC), 3, 12, 0));
      endcase
    end
    wait_leaving();
    repeat (4) @(negedge clk);
    if (model.drops != 8) fail($sformatf("%0d final completions dropped, 8 sent", model.drops));
    if (int'(free) != ENTRIES - 1) begin
      fail($sformatf("%0d entries free after the drops, expected %0d", free, ENTRIES - 1));
    end
    queue_cells(3, cpl_beat(r.requester, r.tag, int'(CPL_SC), 16, 64, 0), 0);
    wait_leaving();
    for (int k = 0; k < 8; k++) begin
      int waited = 0;
      while (int'(free) < 4 && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
      if (int'(free) < 4) begin
        fail($sformatf("request unit %0d of port 6 finds %0d free entries", k, free));
        break;
      end
      send_unit(4, 6);
    end
    held = model.used();
    if (held != ENTRIES) fail($sformatf("%0d of port 6's 32 requests entered", held));
    requester_reset[2] = 1'b0;
    begin
      int answered_before = model.answered;
      int dropped_before = model.dropped;
      drain_answers();
      if (model.answered - answered_before != held || model.dropped != dropped_before) begin
        fail($sformatf(
             "%0d answered and %0d dropped for %0d requests of port 6",
             model.answered - answered_before,
             model.dropped - dropped_before,
             held
             ));
      end
    end
  endtask

  // The answer of a partly completed read carries what is still expected.
  // A read of 400 bytes at offset 17h gets 41 bytes in one cell and 192 in
  // four, so 167 bytes from offset 100h are left (Lower Address 00h). When a
  // beat of the second completion is flagged, 359 bytes from 40h are left.
  logic [15:0] watch_requester;
  logic [ 7:0] watch_tag;
  int          watch_count;
  int          watch_lower;

  always @(posedge clk) begin
    if (cpl_out.valid && cpl_out.ready && cpl_out.data[79:64] == {
            watch_requester[7:0], watch_requester[15:8]
        } && cpl_out.data[87:80] == watch_tag) begin
      watch_count = int'({cpl_out.data[51:48], cpl_out.data[63:56]});
      watch_lower = int'(cpl_out.data[94:88]);
    end
  end

  task automatic test_partial_read();
    request_t r;
    int want_count[2] = '{167, 359};
    int want_lower[2] = '{'h00, 'h40};
    ready_percent = 100;
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 3; k++) send_unit($urandom_range(1, 4));
      r = random_request(2);
      r.mem_read = 1;
      r.write = 0;
      r.four_dw = 0;
      r.address = 64'h8000_0014;
      r.length = 101;
      r.first_be = 4'b1000;
      r.last_be = 4'b0111;
      send_one(r);
      watch_requester = 16'(r.requester);
      watch_tag = 8'(r.tag);
      watch_count = -1;
      watch_lower = -1;
      queue_short(2, cpl_beat(r.requester, r.tag, int'(CPL_SC), 11, 400, 'h17));
      queue_cells(2, cpl_beat(r.requester, r.tag, int'(CPL_SC), 48, 359, 'h40), round == 1);
      complete_some(30);
      wait_leaving();
      drain_answers();
      if (watch_count != want_count[round] || watch_lower != want_lower[round]) begin
        fail($sformatf(
             "partly completed read answered with Byte Count %0d and Lower Address %h, expected %0d and %h",
             watch_count,
             watch_lower,
             want_count[round],
             want_lower[round]
             ));
      end
    end
  endtask

  // Requests with IDO from every port, IDO Completion Enable set on ports 0 to 3
  // only. The answers to ports 4 to 7 carry no IDO.
  int ido_set_count;
  int ido_clear_count;

  always @(posedge clk) begin
    if (cpl_out.valid && cpl_out.ready && answer) begin
      if (cpl_out.meta.dest < PORT_W'(4)) begin
        if (cpl_out.data[10]) ido_set_count++;
      end else if (!cpl_out.data[10]) begin
        ido_clear_count++;
      end
    end
  end

  task automatic test_answer_ido();
    request_t r;
    int sent = 0;
    ido_cpl_en = 8'h0F;
    ido_set_count = 0;
    ido_clear_count = 0;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      for (int k = 0; k < 3; k++) begin
        r = random_request(port);
        r.attr = 4 | (r.attr & 3);
        send_one(r);
        sent++;
      end
    end
    drain_answers();
    if (ido_set_count != sent / 2 || ido_clear_count != sent / 2) begin
      fail($sformatf(
           "%0d answers with IDO toward enabled ports and %0d without toward the others, of %0d each",
           ido_set_count,
           ido_clear_count,
           sent / 2
           ));
    end
  endtask

  // Input p queues final completions toward port 4 and sends some, one long
  // completion is cut after its first grant, and then input p's queues
  // toward port 4 are flushed. Every entry of port 4 goes with the flush's
  // end, and later completions toward port 4 free their entries as before.
  // Completions of port 1 queued before input p's own flush leave their
  // entries to the answers, although a flush toward port 1 follows.
  task automatic test_flush_free();
    int closing_cut = 0;
    age_limit = '0;
    keep_some = 0;
    for (int round = 0; round < 6; round++) begin
      logic [BEAT_W-1:0] sent[$];
      int held;
      for (int k = 0; k < 3; k++) send_unit($urandom_range(2, 4), 4);
      send_unit(3, 1);
      foreach (model.entries[k]) begin
        request_t r = model.entries[k].request;
        logic [BEAT_W-1:0] hdr;
        if (r.src == 1) begin
          keep_queue.push_back('{cpl_beat(r.requester, r.tag, int'(CPL_SC), 0, 4, 0), 1});
          continue;
        end
        case (k % 3)
          0: hdr = cpl_beat(r.requester, r.tag, int'(CPL_SC), 1, 4, 0);
          1: hdr = cpl_beat(r.requester, r.tag, int'(CPL_SC), 40 + k, 4 * (40 + k), 0);
          default: hdr = cpl_beat(r.requester, r.tag, int'(CPL_UR), 0, 4, 0);
        endcase
        keep_queue.push_back('{hdr, 4});
        if (k % 3 != 2) sent.push_back(hdr);
      end
      while (keep_queue.size() > 0) @(negedge clk);
      repeat (3) @(negedge clk);
      foreach (sent[k]) begin
        if (cells_of(sent[k]) == 1) queue_short(4, sent[k]);
        else queue_cells(4, sent[k], 0);
      end
      while (!leaving_idle()) begin
        bit cut_now = 0;
        foreach (model.entries[k]) if (model.entries[k].closing) cut_now = 1;
        if (cut_now && $urandom_range(3) == 0) break;
        @(negedge clk);
      end
      stop_leaving = 1;
      while (grant_beat >= 0) @(negedge clk);
      cell_queue[4].delete();
      repeat (4) @(negedge clk);
      foreach (model.entries[k]) if (model.entries[k].closing) closing_cut++;
      flush_request = 4;
      repeat (4) @(negedge clk);
      stop_leaving = 0;
      if (model.count_src(4) != 0) begin
        fail($sformatf("%0d entries of port 4 left after the flush toward it", model.count_src(4)));
      end

      send_unit(4, 4);
      foreach (model.entries[k]) begin
        request_t r = model.entries[k].request;
        if (r.src == 4) queue_long(4, r.requester, r.tag, 0);
      end
      wait_leaving();
      if (model.count_src(4) != 0) fail("completions toward port 4 after its flush left entries");

      held = model.count_src(1);
      requester_reset[PORT] = 1'b1;
      repeat (10) @(negedge clk);
      requester_reset[PORT] = 1'b0;
      repeat (4) @(negedge clk);
      flush_request = 1;
      repeat (4) @(negedge clk);
      if (model.count_src(1) != held) fail("a flush after input p's own freed entries");
      begin
        int answered_before = model.answered;
        drain_answers();
        if (model.answered - answered_before != held) begin
          fail($sformatf(
               "%0d of port 1's %0d entries answered", model.answered - answered_before, held));
        end
      end
    end
    if (closing_cut == 0) fail("no long completion was cut by the flush");
    $display("%0d entries freed by flushes, %0d of them cut halfway", model.cuts, closing_cut);
  endtask

  // reset in mid-traffic, then a request in the first cycle after it
  task automatic test_reset();
    for (int k = 0; k < 5; k++) send_unit(3);
    reset_dut();
    if (free != ENTRIES) fail("free not reset");
    send_unit(1);
    repeat (4) @(negedge clk);
    if (model.used() != 1 || free != ENTRIES - 1) fail("entry after reset not kept");
    drain_answers();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    answer = 1'b0;
    requester_reset = '0;
    toggle_levels = 0;
    rsv_clear = 1'b0;
    tick_every = 0;
    age_limit = '0;
    ready_percent = 100;
    stop_leaving = 0;
    grant_beat = -1;
    model = new();
    drop_valid = 1'b0;
    keep_valid = 1'b0;
    flushed_valid = 1'b0;
    flush_request = -1;
    keep_some = 1;
    ido_cpl_en = NUM_ROOT_PORTS'($urandom);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    reset_dut();
    case (test_name)
      "fill": test_fill();
      "age": test_age();
      "answer": test_answer();
      "random": test_random();
      "long_cut": test_long_cut();
      "reset": test_reset();
      "orphan_answer": test_orphan_answer();
      "orphan_enter": test_orphan_enter();
      "orphan_complete": test_orphan_complete();
      "orphan_age": test_orphan_age();
      "orphan_random": test_orphan_random();
      "drop_free": test_drop_free();
      "partial_read": test_partial_read();
      "answer_ido": test_answer_ido();
      "flush_free": test_flush_free();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (8) @(negedge clk);
    $display("%s: %0d finals, %0d aged, %0d answered, %0d dropped, %0d updates, %0d verdict drops",
             test_name, model.finals, model.aged, model.answered, model.dropped, model.updates,
             model.drops);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
