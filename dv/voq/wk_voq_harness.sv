module wk_voq_harness
  import wk_pkg::*;
  import wk_voq_model_pkg::*;
#(
    parameter int INPUT = 3
) (
    input logic clk,
    input logic rst_n
);

  wk_tlp_if tlp_in ();
  wk_sched_if sched ();
  wk_credit_if credit[NUM_PORTS] ();
  wk_cell_if cell_out ();
  wk_depart_if depart ();
  wk_credit_ret_if credit_ret ();
  wk_contain_if contain ();
  wk_scrub_if scrub[5] ();
  wk_err_if err ();
  wk_blk_cfg_if blk ();
  wk_discard_if discard ();
  wk_port_cfg_if route[NUM_ROOT_PORTS] ();
  logic [NUM_ROOT_PORTS-1:0] stall_event;
  logic cpl_drop;
  logic cpl_keep;
  logic [BEAT_W-1:0] cpl_hdr;
  logic [PORT_W-1:0] cpl_dest;
  logic flushed_valid;
  logic [PORT_W-1:0] flushed_port;

  wk_voq #(
      .INPUT(INPUT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tlp_in       (tlp_in),
      .sched        (sched),
      .credit       (credit),
      .cell_out     (cell_out),
      .depart       (depart),
      .credit_ret   (credit_ret),
      .contain      (contain),
      .discard      (discard),
      .scrub        (scrub),
      .err          (err),
      .blk          (blk),
      .route        (route),
      .stall_event  (stall_event),
      .cpl_drop     (cpl_drop),
      .cpl_keep     (cpl_keep),
      .cpl_hdr      (cpl_hdr),
      .cpl_dest     (cpl_dest),
      .flushed_valid(flushed_valid),
      .flushed_port (flushed_port)
  );

  // Completions reported toward the peer table, by serial, and the ends of
  // flushes toward each port
  int kept_serials[$];
  int dropped_serials[$];
  int kept_dests[$];
  int flush_ends[NUM_PORTS];

  initial foreach (flush_ends[j]) flush_ends[j] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_keep && cpl_drop) fail("completion reported both queued and dropped");
      if (cpl_keep) kept_serials.push_back(int'({cpl_hdr[71:64], cpl_hdr[79:72]}));
      if (cpl_drop) dropped_serials.push_back(int'({cpl_hdr[71:64], cpl_hdr[79:72]}));
      if (cpl_keep) kept_dests.push_back(int'(cpl_dest));
      if (flushed_valid) flush_ends[flushed_port]++;
    end
  end

  // completion tracker stand-in, the tags whose requests have ended
  logic [2**TAG_W-1:0] ended_tags = '0;
  int kills = 0;
  int departures = 0;

  assign depart.live = !ended_tags[depart.tag];

  // checks and counts
  int errors = 0;
  int cycle = 0;
  int delivered = 0;
  int packed_cells = 0;
  int packed_tlps = 0;
  int uerr_tlps = 0;
  int discards = 0;
  // converted requests delivered, by source (flush, verdict) and IDO bit
  int converted_ido[2][2] = '{'{0, 0}, '{0, 0}};
  int dbe_events = 0;
  int claims_seen = 0;
  int stall_events = 0;
  int cells_seen = 0;
  bit quiet = 0;
  bit flush_at_grant = 0;
  bit flush_mid_cell = 0;
  bit flush_after_pair = 0;
  bit verbose = 0;
  initial verbose = $test$plusargs("verbose");

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR %0t input %0d: %s", $time, INPUT, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // timeslot phase, owned by the scheduler
  logic [PHASE_W-1:0] phase;
  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end
  assign sched.phase = phase;

  // credit ledgers and port state of the nine outputs
  int      avail_hdr  [NUM_PORTS] [NUM_CLASSES];
  int      avail_data [NUM_PORTS] [NUM_CLASSES];
  bit      hdr_inf    [NUM_PORTS] [NUM_CLASSES];
  bit      data_inf   [NUM_PORTS] [NUM_CLASSES];
  int      peak_hdr   [NUM_PORTS] [NUM_CLASSES];
  int      peak_data  [NUM_PORTS] [NUM_CLASSES];
  bit      pool_ok    [NUM_PORTS];
  bit      blocked    [NUM_PORTS];
  wk_mps_e mps        [NUM_PORTS];
  bit      claim_valid[NUM_PORTS] [NUM_CLASSES];
  bit      rcb128     [NUM_PORTS];
  int      claim_src  [NUM_PORTS] [NUM_CLASSES];

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_ledger
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      always_comb begin
        credit[j].avail[c].hdr_inf = hdr_inf[j][c];
        credit[j].avail[c].data_inf = data_inf[j][c];
        credit[j].avail[c].hdr = (avail_hdr[j][c] > 255) ? 8'd255 : 8'(avail_hdr[j][c]);
        credit[j].avail[c].data = (avail_data[j][c] > 4095) ? 12'd4095 : 12'(avail_data[j][c]);
        credit[j].claim_valid[c] = claim_valid[j][c];
        credit[j].claim_src[c] = PORT_W'(claim_src[j][c]);
      end
      // claims of the other inputs
      for (genvar i = 0; i < NUM_PORTS; i++) begin : g_other
        if (i != INPUT) begin : g_tie
          assign credit[j].claim_req[c][i] = 1'b0;
        end
      end
    end
    always_comb begin
      credit[j].pool_ok = pool_ok[j];
      credit[j].pool_two = pool_ok[j];
      credit[j].blocked = blocked[j];
      credit[j].held = blocked[j];
      credit[j].peer_np = credit[j].avail[CLS_NP];
      credit[j].mps = mps[j];
    end
    assign contain.blocked[j] = blocked[j];
    assign contain.held[j] = blocked[j];
  end

  // ido completion enable of each root port
  bit [NUM_ROOT_PORTS-1:0] ido_cpl_en = '0;
  bit own_ido_en;

  assign own_ido_en = INPUT < NUM_ROOT_PORTS && ido_cpl_en[INPUT%NUM_ROOT_PORTS];

  for (genvar j = 0; j < NUM_ROOT_PORTS; j++) begin : g_route
    assign route[j].rcb_128 = rcb128[j];
    assign route[j].ido_cpl_en = ido_cpl_en[j];
  end

  // the peak a ledger showed since its port came up
  always @(posedge clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (blocked[j]) begin
          peak_hdr[j][c]  <= 0;
          peak_data[j][c] <= 0;
        end else begin
          if (avail_hdr[j][c] > peak_hdr[j][c]) peak_hdr[j][c] <= avail_hdr[j][c];
          if (avail_data[j][c] > peak_data[j][c]) peak_data[j][c] <= avail_data[j][c];
        end
      end
    end
  end

  assign contain.contained   = '0;
  assign contain.reasm_valid = 1'b0;
  assign contain.reasm_port  = '0;
  assign contain.tags_valid  = 1'b0;
  assign contain.tags_port   = '0;
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_contain_other
    if (i != INPUT) begin : g_tie
      assign contain.flush_done[i] = 1'b0;
      assign contain.discard_pulse[i] = 1'b0;
      assign contain.reasm_done[i] = 1'b0;
    end else begin : g_own
      assign contain.reasm_done[i] = 1'b0;
    end
  end
  assign contain.tags_done = 1'b0;

  logic              flush_valid;
  logic [PORT_W-1:0] flush_port;
  assign contain.flush_valid = flush_valid;
  assign contain.flush_port  = flush_port;

  // scrubber stand-in: asks for every word of every memory when enabled
  bit scrub_on = 0;
  int scrub_acks[5];
  int scrub_fixed[5];
  int scrub_uncorrectable[5];
  for (genvar k = 0; k < 5; k++) begin : g_scrub
    assign scrub[k].req = scrub_on;
    always @(posedge clk) begin
      if (!rst_n) begin
        scrub_acks[k] <= 0;
        scrub_fixed[k] <= 0;
        scrub_uncorrectable[k] <= 0;
      end else begin
        if (scrub[k].ack) scrub_acks[k] <= scrub_acks[k] + 1;
        if (scrub[k].ack && scrub[k].sbe) scrub_fixed[k] <= scrub_fixed[k] + 1;
        if (scrub[k].ack && scrub[k].dbe) scrub_uncorrectable[k] <= scrub_uncorrectable[k] + 1;
      end
    end
  end

  logic [15:0] claim_wait;
  logic [15:0] stall_limit;
  assign blk.prescale = '0;
  assign blk.cpl_timeout = '0;
  assign blk.claim_wait = claim_wait;
  assign blk.stall_limit = stall_limit;
  assign blk.scrub_enable = 1'b0;

  task automatic ledger_reset();
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        avail_hdr[j][c] = 64;
        avail_data[j][c] = 1024;
        hdr_inf[j][c] = 0;
        data_inf[j][c] = 0;
        claim_valid[j][c] = 0;
        claim_src[j][c] = 0;
      end
      pool_ok[j] = 1;
      blocked[j] = 0;
      mps[j] = MPS_256;
      rcb128[j] = j == HOST_PORT;
    end
  endtask

  initial begin
    ledger_reset();
    flush_valid = 0;
    flush_port  = '0;
    claim_wait  = 16'd8;
    stall_limit = 16'd0;
  end

  // ingress driver
  int serial_next = 1;
  int arrival_next = 0;
  int posted_count[NUM_PORTS];
  voq_tlp pending[NUM_PORTS][$];
  int charged_hdr[NUM_CLASSES];
  int charged_data[NUM_CLASSES];
  int returned_hdr[NUM_CLASSES];
  int returned_data[NUM_CLASSES];
  int expect_discards = 0;
  int discarded[NUM_PORTS][NUM_CLASSES];
  int expected[NUM_PORTS][NUM_CLASSES];

  task automatic expect_discard(int p, wk_class_e c);
    expected[p][c]++;
    expect_discards++;
  endtask

  // Input 8 reinitializes itself after an uncorrectable error in its queue
  // memories. Every tlp still held is then gone: requests are ended by the
  // tracker, and the others are counted as host discards.
  int purges = 0;
  int host_lost = 0;
  int host_lost_expected = 0;
  int ended_serials[$];

  task automatic lose(voq_tlp t);
    if (t.cls == CLS_NP) ended_serials.push_back(t.serial);
    else begin
      host_lost_expected++;
      expect_discards++;
    end
  endtask

  initial begin
    tlp_in.valid = 0;
    tlp_in.data = '0;
    tlp_in.sop = 0;
    tlp_in.eop = 0;
    tlp_in.nbytes = '0;
    tlp_in.good = 0;
    tlp_in.nullify = 0;
    tlp_in.meta = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      charged_hdr[c]   = 0;
      charged_data[c]  = 0;
      returned_hdr[c]  = 0;
      returned_data[c] = 0;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      posted_count[j] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        expected[j][c]  = 0;
        discarded[j][c] = 0;
      end
    end
  end

  function automatic int next_serial();
    next_serial = serial_next;
    serial_next = (serial_next == 65535) ? 1 : serial_next + 1;
  endfunction

  // what the store should do with a tlp that ends now
  int pieces_made = 0;

  task automatic settle(voq_tlp t);
    voq_tlp pieces[$];
    wk_class_e charge_cls;
    if (!t.good) return;

    // A completion toward a root-port input's own port is a ur completion of
    // the ingress, which holds the request's non-posted header.
    charge_cls = (t.cls == CLS_CPL && t.dest == INPUT && INPUT != HOST_PORT) ? CLS_NP : t.cls;
    charged_hdr[charge_cls] += 1;
    charged_data[charge_cls] += t.charged();
    if (blocked[t.dest]) begin
      expect_discard(t.dest, t.cls);
      if (t.cls == CLS_NP && INPUT != HOST_PORT) begin
        voq_tlp u;
        u = new();
        u.serial = t.serial;
        u.kind = KIND_CPL;
        u.cls = CLS_CPL;
        u.dest = INPUT;
        u.converted = 1;
        u.at_verdict = 1;
        u.flush_port = t.dest;
        ur_bytes(t, t.dest, own_ido_en, u);
        u.arrival = arrival_next++;
        u.posted_before = posted_count[INPUT];
        pending[INPUT].push_back(u);
      end
      return;
    end
    split_tlp(t, split_bytes(mps[t.dest]), rcb128[t.dest] ? 128 : 64, pieces);
    foreach (pieces[k]) begin
      voq_tlp p = pieces[k];
      p.arrival = arrival_next++;
      p.posted_before = posted_count[t.dest];
      if (p.cls == CLS_P) posted_count[t.dest]++;
      pending[t.dest].push_back(p);
    end
    pieces_made += pieces.size();
  endtask

  // Beats change at the falling edge and are taken at the rising edge, and a
  // tlp that follows at once keeps the stream busy without a gap.
  time    neg_stamp = 0;
  bit     last_single = 0;

  // A root port's ingress cannot be held back. With FEED_LINK or FEED_BEAT
  // the stream ignores ready, and a beat that is not taken is lost.
  feed_e feed = FEED_READY;
  int lost_beats = 0;
  int tlp_starts = 0;

  // largest skid queue occupancy of a root-port input, cleared by tests
  int skid_peak = 0;

  if (INPUT != HOST_PORT) begin : g_skid_peak
    always @(posedge clk) begin
      if (rst_n && int'(dut.u_write.g_port_ready.skid_count) > skid_peak)
        skid_peak <= int'(dut.u_write.g_port_ready.skid_count);
    end
  end

  // the store takes beats once its free list is built
  task automatic set_feed(feed_e how);
    while (!tlp_in.ready) @(posedge clk);
    hold_reset();
    feed = how;
  endtask

  // Gen3 x4 in thousandths of a byte per cycle, and what a tlp adds on the
  // link (sequence number, LCRC and framing), paced as the link model paces
  // its packets
  localparam int LINK_MILLI = 4 * 2564;
  localparam int LINK_EXTRA = 8;
  int link_budget = 0;
  int budget_cycle = 0;

  task automatic link_pace(int cost);
    forever begin
      link_budget += LINK_MILLI * (cycle - budget_cycle);
      budget_cycle = cycle;
      // An idle link carries over one beat and its framing besides the
      // current cycle's share. A cap at the cost of a first beat would drop
      // the remainder at every tlp start and pace one-beat tlps at 2 or 3
      // cycles, below the link rate.
      if (link_budget > 1000 * (BEAT_BYTES + LINK_EXTRA) + LINK_MILLI)
        link_budget = 1000 * (BEAT_BYTES + LINK_EXTRA) + LINK_MILLI;
      if (link_budget >= cost) break;
      tlp_in.valid = 1'b0;
      @(negedge clk);
    end
    link_budget -= cost;
  endtask

  // The physical layer of the interface specification (Receive and transmit
  // streams) at Gen3 x4. The partner sends every packet queued, back to back,
  // with its sequence number, LCRC and framing, and is never held back. A
  // packet beat is presented, one per cycle at most, once the link has carried
  // it. Behind the stream the data link layer sends tlp beat k in the cycle
  // after packet beat k + 1 and the last one two cycles after the last packet
  // beat, and the ingress adds a fixed delay that the stream need not model.
  localparam int HOLD_DLL_BYTES = 6;
  localparam int HOLD_FRAMING = 2;
  localparam int HOLD_BYTES = 384;

  typedef struct {
    voq_tlp tlp;
    int     beat;
    int     at;
  } hold_beat_t;

  voq_tlp     hold_q      [$];
  hold_beat_t hold_out    [$];
  longint     link_sent = 0;
  longint     link_carried = 0;
  longint     link_presented = 0;
  int         hold_offset = 0;
  // the largest hold in thousandths of a byte, cleared by tests
  int         hold_peak = 0;
  bit         hold_beat_up = 0;
  hold_beat_t hold_now;

  task automatic hold_reset();
    hold_q.delete();
    hold_out.delete();
    link_sent = 0;
    link_carried = 0;
    link_presented = 0;
    hold_offset = 0;
  endtask

  always @(negedge clk) begin
    if (feed == FEED_HOLD && rst_n) begin
      // stream beat of this cycle
      hold_beat_up = hold_out.size() != 0 && hold_out[0].at == cycle;
      if (hold_beat_up) begin
        hold_now = hold_out.pop_front();
        present_beat(hold_now.tlp, hold_now.beat);
      end else begin
        tlp_in.valid = 1'b0;
        tlp_in.sop = 1'b0;
        tlp_in.eop = 1'b0;
      end

      // link time of this cycle, and the packet beat that it completes
      link_carried += LINK_MILLI;
      if (link_carried > link_sent) link_carried = link_sent;
      if (hold_q.size() != 0) begin
        automatic voq_tlp t = hold_q[0];
        automatic int size = t.bytes.size() + (t.dllp ? 0 : HOLD_DLL_BYTES);
        automatic int left = size - hold_offset;
        automatic int bytes = (left > BEAT_BYTES) ? BEAT_BYTES : left;
        automatic int cost = 1000 * (bytes + ((hold_offset == 0) ? HOLD_FRAMING : 0));
        if (link_carried - link_presented >= cost) begin
          automatic int k = hold_offset / BEAT_BYTES;
          link_presented += cost;
          hold_offset += bytes;
          if (!t.dllp) begin
            automatic int last = t.beats() - 1;
            if (k >= 1 && k - 1 < last) hold_out.push_back('{t, k - 1, cycle + 1});
            if (hold_offset >= size) hold_out.push_back('{t, last, cycle + 2});
          end
          if (hold_offset >= size) begin
            void'(hold_q.pop_front());
            hold_offset = 0;
            if (t.dllp) t.sent = 1;
          end
        end
      end
      if (link_carried - link_presented > 64'(hold_peak))
        hold_peak = int'(link_carried - link_presented);
      if (link_carried - link_presented > 1000 * HOLD_BYTES)
        fail($sformatf("link hold of %0d bytes, past the physical layer's bound",
                       (link_carried - link_presented) / 1000));
    end
  end

  always @(posedge clk) begin
    if (feed == FEED_HOLD && rst_n && hold_beat_up) begin
      automatic voq_tlp t = hold_now.tlp;
      if (!tlp_in.ready) begin
        lost_beats++;
        fail($sformatf("beat %0d of serial %0d lost", hold_now.beat, t.serial));
      end
      if (hold_now.beat == 0) tlp_starts++;
      if (hold_now.beat == t.beats() - 1) begin
        settle(t);
        t.sent = 1;
        if (verbose) begin
          $display("%0t sent serial %0d kind %s to %0d beats %0d", $time, t.serial,
                   t.kind.name(), t.dest, t.beats());
        end
      end
    end
  end

  // Tests queue tlps and wait for them, and one process drives the stream.
  voq_tlp tx_q            [$];
  int     tx_gap          [$];

  task automatic send(voq_tlp t, int gap = 0);
    tx_q.push_back(t);
    tx_gap.push_back(gap);
    while (!t.sent) @(posedge clk);
  endtask

  initial begin
    forever begin
      voq_tlp t;
      int gap;
      while (tx_q.size() == 0) @(posedge clk);
      t   = tx_q.pop_front();
      gap = tx_gap.pop_front();
      if (feed == FEED_HOLD) begin
        automatic int size = t.bytes.size() + (t.dllp ? 0 : HOLD_DLL_BYTES);
        // A packet that finds the link idle started just too late for its
        // first beat to be presented in the cycle before, the phase of the
        // partner's clock that leaves the most link data held.
        if (link_carried == link_sent) begin
          link_carried = link_sent - 1 +
              1000 * (((size > BEAT_BYTES) ? BEAT_BYTES : size) + HOLD_FRAMING);
        end
        hold_q.push_back(t);
        link_sent += 1000 * (size + HOLD_FRAMING);
      end else begin
        drive(t, gap);
        t.sent = 1;
      end
    end
  end

  // beat k of a tlp on the input, with the sideband the ingress gives it
  function automatic void present_beat(voq_tlp t, int k);
    int n = t.beats();
    logic [BEAT_W-1:0] beat = '0;
    wk_tlp_meta_t meta = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (16 * k + b < t.bytes.size()) beat[8*b+:8] = t.bytes[16*k+b];
    end
    meta.dest = PORT_W'(t.dest);
    meta.cls = t.cls;
    meta.ro = t.ro;
    meta.ido = t.ido;
    meta.relaxed_cpl = t.relaxed;
    meta.order_id = t.order_id;
    tlp_in.valid = 1'b1;
    tlp_in.data = beat;
    tlp_in.sop = k == 0;
    tlp_in.eop = k == n - 1;
    tlp_in.nbytes = (k == n - 1) ? NBYTES_W'(t.bytes.size() - 16 * k) : NBYTES_W'(16);
    tlp_in.good = (k == n - 1) ? t.good : 1'b0;
    tlp_in.meta = meta;
  endfunction

  task automatic drive(voq_tlp t, int gap);
    int n = t.beats();
    int purge_mark = 0;
    for (int k = 0; k < n; k++) begin
      if (feed == FEED_READY || feed == FEED_PACED) begin
        // a new tlp starts two cycles after the previous one at the earliest
        if (k != 0 || $time != neg_stamp) @(negedge clk);
        else if (last_single) @(negedge clk);
      end else if (k != 0 || $time != neg_stamp) @(negedge clk);
      if (feed == FEED_PACED || feed == FEED_LINK) begin
        link_pace(
            1000 * (((k == n - 1) ? t.bytes.size() - 16 * k : 16) + ((k == 0) ? LINK_EXTRA : 0)));
      end
      present_beat(t, k);
      @(posedge clk);
      if (feed == FEED_LINK || feed == FEED_BEAT) begin
        if (!tlp_in.ready && rst_n) begin
          lost_beats++;
          fail($sformatf("beat %0d of serial %0d lost", k, t.serial));
        end
      end else begin
        while (!tlp_in.ready && rst_n) @(posedge clk);
      end
      // a reset drops the tlp being sent
      if (!rst_n) begin
        tlp_in.valid = 1'b0;
        return;
      end
      if (k == 0) purge_mark = purges;
      if (k == 0) tlp_starts++;
      if (k == n - 1 && purges != purge_mark)
        fail($sformatf("serial %0d cut by a purge", t.serial));
      if (k == n - 1) settle(t);
      if (verbose && k == n - 1) begin
        $display("%0t sent serial %0d kind %s to %0d beats %0d", $time, t.serial, t.kind.name(),
                 t.dest, n);
      end
    end
    @(negedge clk);
    tlp_in.valid = 1'b0;
    tlp_in.sop = 1'b0;
    tlp_in.eop = 1'b0;
    neg_stamp = $time;
    last_single = n == 1;
    repeat (gap) @(posedge clk);
  endtask

  // credit returns toward the ingress
  always @(posedge clk) begin
    if (rst_n && credit_ret.valid && verbose)
      $display(
          "%0t return cls %0d hdr %0d data %0d",
          $time,
          credit_ret.cls,
          credit_ret.hdr,
          credit_ret.data
      );
    if (rst_n && credit_ret.valid) begin
      returned_hdr[credit_ret.cls]  <= returned_hdr[credit_ret.cls] + int'(credit_ret.hdr);
      returned_data[credit_ret.cls] <= returned_data[credit_ret.cls] + int'(credit_ret.data);
    end
  end

  always @(posedge clk) begin
    if (rst_n && discard.valid && discard.port == PORT_W'(HOST_PORT) &&
        discard.kind == wk_reg_pkg::DISCARD_UNCORR) begin
      host_lost <= host_lost + 1;
      if (INPUT != HOST_PORT) fail("root-port input reports a host discard");
    end else if (rst_n && discard.valid) begin
      if (int'(discard.kind) >= NUM_CLASSES) fail("discard of an unexpected kind");
      else discarded[discard.port][discard.kind] <= discarded[discard.port][discard.kind] + 1;
      if (!contain.discard_pulse[INPUT]) fail("discard without its pulse");
    end
    if (rst_n && contain.discard_pulse[INPUT]) discards <= discards + 1;
    if (rst_n && err.event_pulse[ERR_UNCORR_INTERNAL]) dbe_events <= dbe_events + 1;
    if (rst_n && stall_event != '0) stall_events <= stall_events + $countones(stall_event);
  end

  // model scheduler: grants one voq per timeslot from the weights of phase 3
  bit grant_enable = 1;
  int grant_percent = 100;
  bit grant_mask[NUM_PORTS];
  int rr = 0;
  int pair_percent = 0;
  int pairs_granted = 0;
  int next_pairs_granted = 0;
  typedef struct {
    int       out;
    wk_need_t need;
    wk_need_t second;
    bit       two;
    int       at;
    // the partner's advertisement as the output showed it at the grant
    int       peak_hdr;
    int       peak_data;
  } grant_rec_t;
  grant_rec_t              grants        [$];
  logic                    grant_valid_q;
  logic       [PORT_W-1:0] grant_out_q;
  logic                    grant_two_q;
  assign sched.grant_valid = grant_valid_q;
  assign sched.grant_out   = grant_out_q;
  assign sched.grant_two   = grant_two_q;

  initial for (int j = 0; j < NUM_PORTS; j++) grant_mask[j] = 1;

  function automatic bit fits(int j, wk_need_t need);
    if (!hdr_inf[j][need.cls] && int'(need.hdr) > avail_hdr[j][need.cls]) return 0;
    if (!data_inf[j][need.cls] && int'(need.data) > avail_data[j][need.cls]) return 0;
    return 1;
  endfunction

  // both cells of a grant against the credits of one class
  function automatic bit fits_both(int j, wk_need_t need, wk_need_t second);
    int hdr;
    int data;
    hdr  = (need.cont ? 0 : int'(need.hdr)) + (second.cont ? 0 : int'(second.hdr));
    data = (need.cont ? 0 : int'(need.data)) + (second.cont ? 0 : int'(second.data));
    if (!hdr_inf[j][need.cls] && hdr > avail_hdr[j][need.cls]) return 0;
    if (!data_inf[j][need.cls] && data > avail_data[j][need.cls]) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_out_q   <= '0;
      grant_two_q   <= 1'b0;
    end else begin
      grant_valid_q <= 1'b0;
      grant_two_q   <= 1'b0;
      if (phase == 2'd3) begin
        int pick;
        pick = -1;
        for (int k = 0; k < NUM_PORTS; k++) begin
          int j;
          wk_need_t need;
          j = (rr + k) % NUM_PORTS;
          need = sched.need[j];
          if (sched.weight[j] != '0) begin
            // the zeroing rules of the weight
            if (!pool_ok[j] || blocked[j] || blocked[INPUT])
              fail($sformatf("weight toward %0d while closed", j));
            if (!need.valid) fail($sformatf("weight toward %0d without a head", j));
            if (!need.cont && !fits(j, need))
              fail($sformatf("weight toward %0d without credits", j));
            if (!need.cont && claim_valid[j][need.cls] && claim_src[j][need.cls] != INPUT) begin
              fail($sformatf(
                   "weight toward %0d on a class claimed by input %0d", j, claim_src[j][need.cls]));
            end
            if (sched.need_second[j].valid) begin
              if (sched.weight[j] < 2)
                fail($sformatf("second cell toward %0d offered from one", j));
              if (sched.need_second[j].cls != need.cls) fail("second cell of another class");
            end
            if (pick < 0 && grant_enable && grant_mask[j] && ($urandom % 100) < grant_percent)
              pick = j;
          end
        end
        if (pick >= 0) begin
          grant_valid_q <= 1'b1;
          grant_out_q <= PORT_W'(pick);
          rr <= (pick + 1) % NUM_PORTS;
          if (sched.need_second[pick].valid && ($urandom % 100) < pair_percent && fits_both(
                  pick, sched.need[pick], sched.need_second[pick]
              )) begin
            grant_two_q <= 1'b1;
          end
        end
      end
    end
  end

  // credits come back from the egress some time after a tlp arrives there
  bit auto_return = 1;
  int return_delay = 12;
  typedef struct {
    int        due;
    int        out;
    wk_class_e cls;
    int        hdr;
    int        data;
  } return_rec_t;
  return_rec_t returns[$];

  // Ledgers change at the falling edge, so the store sees a reservation made
  // in the grant cycle from phase 1 on and no update is lost.
  always @(negedge clk) begin
    while (returns.size() != 0 && returns[0].due <= cycle) begin
      return_rec_t r;
      r = returns.pop_front();
      avail_hdr[r.out][r.cls] = avail_hdr[r.out][r.cls] + r.hdr;
      avail_data[r.out][r.cls] = avail_data[r.out][r.cls] + r.data;
    end
    if (rst_n && phase == 2'd0 && grant_valid_q) begin
      wk_need_t need;
      wk_need_t second;
      int j;
      j = int'(grant_out_q);
      need = sched.need[j];
      second = grant_two_q ? sched.need_second[j] : '0;
      if (!need.cont) begin
        avail_hdr[j][need.cls]  = avail_hdr[j][need.cls] - int'(need.hdr);
        avail_data[j][need.cls] = avail_data[j][need.cls] - int'(need.data);
      end
      if (grant_two_q && !second.cont) begin
        avail_hdr[j][second.cls]  = avail_hdr[j][second.cls] - int'(second.hdr);
        avail_data[j][second.cls] = avail_data[j][second.cls] - int'(second.data);
      end
      if (grant_two_q) pairs_granted++;
      if (grant_two_q && !second.cont) next_pairs_granted++;
      grants.push_back('{out: j, need: need, second: second, two: grant_two_q, at: cycle,
                       peak_hdr: peak_hdr[j][need.cls], peak_data: peak_data[j][need.cls]});
      if (verbose) $display("%0t grant %0d need %p", $time, j, need);
    end
  end

  task automatic give_credits(int j, wk_class_e c, int hdr, int data);
    @(negedge clk);
    avail_hdr[j][c]  = avail_hdr[j][c] + hdr;
    avail_data[j][c] = avail_data[j][c] + data;
  endtask

  // set a ledger outside the scheduler's sampling window
  task automatic set_credits(int j, wk_class_e c, int hdr, int data);
    while (phase != 2'd0) @(posedge clk);
    @(negedge clk);
    avail_hdr[j][c]  = hdr;
    avail_data[j][c] = data;
  endtask

  // cell receiver and reassembly per output
  int           beat_in_cell = 0;
  grant_rec_t   cur_grant;
  byte unsigned rx_bytes            [NUM_PORTS]           [$];
  bit           rx_busy             [NUM_PORTS];
  bit           rx_uerr             [NUM_PORTS];
  voq_tlp       cell_starts         [        $];
  int           cell_sop_count = 0;
  bit           expect_uerr = 0;
  // banks whose every word read has an uncorrectable lane, checked beat by beat when set
  bit           bank_uerr_check = 0;
  bit           bank_uerr           [        2] = '{0, 0};

  initial for (int j = 0; j < NUM_PORTS; j++) rx_busy[j] = 0;

  function automatic voq_tlp find_pending(int j, int serial);
    foreach (pending[j][k]) if (pending[j][k].serial == serial) return pending[j][k];
    return null;
  endfunction

  // ordering at the output, against every earlier tlp still queued
  task automatic check_order(int j, voq_tlp x);
    foreach (pending[j][k]) begin
      voq_tlp y;
      y = pending[j][k];
      if (y.arrival >= x.arrival) continue;
      if (y.cls == x.cls) begin
        fail($sformatf(
             "serial %0d passed serial %0d of its own class toward %0d", x.serial, y.serial, j));
      end else if (y.cls == CLS_P) begin
        bit may_pass;
        may_pass = (x.cls == CLS_CPL && (x.ro || x.relaxed)) || (x.ido && x.order_id != y.order_id);
        if (!may_pass) begin
          fail($sformatf("serial %0d passed posted serial %0d toward %0d", x.serial, y.serial, j));
        end
      end
    end
  endtask

  function automatic bit same_bytes(byte unsigned a[$], byte unsigned b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[k]) if (a[k] != b[k]) return 0;
    return 1;
  endfunction

  task automatic deliver(int j);
    voq_tlp x;
    int serial;
    serial = serial_of(rx_bytes[j]);
    x = find_pending(j, serial);
    if (x == null) begin
      fail($sformatf(
           "tlp serial %0d toward %0d was not expected there (lost, duplicated or misrouted)",
           serial,
           j
           ));
      return;
    end
    if (rx_uerr[j]) begin
      uerr_tlps++;
      if (!expect_uerr) fail($sformatf("serial %0d flagged uncorrectable", serial));
    end else if (!same_bytes(rx_bytes[j], x.bytes)) begin
      int at = 0;
      while (at < rx_bytes[j].size() && at < x.bytes.size() && rx_bytes[j][at] == x.bytes[at]) at++;
      fail($sformatf(
           "serial %0d toward %0d arrived with different contents (%0d bytes, %0d expected, first difference at byte %0d)",
           serial,
           j,
           rx_bytes[j].size(),
           x.bytes.size(),
           at
           ));
    end
    if (verbose) $display("%0t delivered serial %0d to %0d", $time, serial, j);
    if (x.converted && !rx_uerr[j] && rx_bytes[j].size() > 1) begin
      converted_ido[x.at_verdict][rx_bytes[j][1][2]]++;
    end
    check_order(j, x);
    foreach (pending[j][k]) begin
      if (pending[j][k] == x) begin
        pending[j].delete(k);
        break;
      end
    end
    delivered++;
  endtask

  // the need reserved by a grant covers exactly the tlps that start in its cell
  task automatic check_cell(grant_rec_t g, voq_tlp starts[$]);
    int hdr;
    int data;
    int sum_hdr;
    int sum_data;
    voq_tlp first;
    voq_tlp t;
    sum_hdr  = 0;
    sum_data = 0;
    if (g.need.cont && starts.size() != 0) fail("continuation cell starts a tlp");
    if (!g.need.cont && starts.size() == 0) fail("first cell of a grant starts no tlp");
    foreach (starts[k]) begin
      t = starts[k];
      tlp_need(t, hdr, data);
      if (t.converted) begin
        hdr  = 1;
        data = 0;
      end
      sum_hdr += hdr;
      sum_data += data;
      if (k == 0) first = t;
      if (starts.size() > 1) begin
        // packing rules
        if (t.beats() > CELL_BEATS)
          fail($sformatf("serial %0d of %0d beats packed", t.serial, t.beats()));
        if (t.cls != first.cls) fail("cell packs two classes");
        if (t.cls != CLS_P && t.posted_before != first.posted_before) begin
          fail($sformatf(
               "cell packs serial %0d behind a posted tlp that entered after serial %0d",
               t.serial,
               first.serial
               ));
        end
      end
    end
    if (starts.size() > 1) begin
      packed_cells++;
      packed_tlps += starts.size();
      if (!hdr_inf[g.out][first.cls] && sum_hdr > g.peak_hdr) begin
        fail("packed cell needs more header credits than the partner advertised");
      end
      if (!data_inf[g.out][first.cls] && sum_data > g.peak_data) begin
        fail("packed cell needs more data credits than the partner advertised");
      end
    end
    if (!g.need.cont && (sum_hdr != int'(g.need.hdr) || sum_data != int'(g.need.data))) begin
      fail($sformatf(
           "grant toward %0d reserved %0d/%0d, cell needs %0d/%0d",
           g.out,
           g.need.hdr,
           g.need.data,
           sum_hdr,
           sum_data
           ));
    end
    if (auto_return && !g.need.cont) begin
      returns.push_back('{due: cycle + return_delay, out: g.out, cls: g.need.cls,
                        hdr: int'(g.need.hdr), data: int'(g.need.data)});
    end
  endtask

  // one beat of a cell toward output j, whose bytes follow those of its lane's earlier beats
  typedef struct {
    bit                valid;
    bit                sop;
    bit                eop;
    int                nbytes;
    logic [BEAT_W-1:0] data;
    bit                uerr;
    bit                kill;
  } rx_beat_t;

  rx_beat_t second_beats[CELL_BEATS];
  voq_tlp second_starts[$];

  // lane 0 is checked as it crosses, so only its beats see the departure check
  task automatic rx_beat(grant_rec_t g, rx_beat_t b, int index, bit lane0, ref voq_tlp starts[$]);
    int j;
    j = g.out;
    if (b.valid) begin
      if (b.sop) begin
        if (rx_busy[j]) fail($sformatf("sop inside a tlp toward %0d", j));
        rx_bytes[j].delete();
        rx_busy[j] = 1;
        rx_uerr[j] = 0;
      end else if (!rx_busy[j]) begin
        fail($sformatf("data beat outside a tlp toward %0d", j));
      end
      for (int k = 0; k < b.nbytes; k++) rx_bytes[j].push_back(b.data[8*k+:8]);
      if (b.uerr) rx_uerr[j] = 1;
      if (bank_uerr_check && b.uerr != bank_uerr[index/2]) begin
        fail($sformatf("beat %0d toward %0d: uerr %0b from bank %0d", index, j, b.uerr, index / 2));
      end
      if (b.sop) begin
        voq_tlp found;
        bit request;
        bit [7:0] tag;
        found = find_pending(j, serial_of(rx_bytes[j]));
        if (found != null) starts.push_back(found);

        // a host request asks the tracker for its tag and crosses killed once the tag has ended
        request = INPUT == HOST_PORT && found != null && found.cls == CLS_NP && !b.uerr;
        tag = rx_bytes[j][6];
        if (!lane0) begin
          if (request) fail($sformatf("host request serial %0d starts on lane 1", found.serial));
        end else if (depart.check !== request || (request && depart.tag !== tag)) begin
          fail($sformatf(
               "departure check %0b of tag %h, expected %0b", depart.check, depart.tag, request));
        end
        if (b.kill !== (lane0 && request && ended_tags[tag])) begin
          fail($sformatf("kill %0b for serial %0d", b.kill, serial_of(rx_bytes[j])));
        end
        if (request) departures++;
        if (b.kill) kills++;
      end else if (b.kill || (lane0 && depart.check)) begin
        fail("kill or departure check outside a start beat");
      end
      if (b.eop) begin
        rx_busy[j] = 0;
        if (index == CELL_BEATS - 1) check_cell(g, starts);
        deliver(j);
      end
    end
    if (index == CELL_BEATS - 1 && !(b.valid && b.eop)) check_cell(g, starts);
  endtask

  function automatic rx_beat_t lane_beat(int lane);
    rx_beat_t b;
    b.valid  = cell_out.valid[lane];
    b.sop    = cell_out.sop[lane];
    b.eop    = cell_out.eop[lane];
    b.nbytes = int'(cell_out.nbytes[lane]);
    b.data   = cell_out.data[lane];
    b.uerr   = cell_out.uerr[lane];
    b.kill   = cell_out.kill[lane];
    return b;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cell_out.cell_valid[0]) begin
      if (beat_in_cell == 0) begin
        if (grants.size() == 0) begin
          fail("cell without a grant");
          cur_grant = '{
              out: 0,
              need: '0,
              second: '0,
              two: 0,
              at: 0,
              peak_hdr: 0,
              peak_data: 0
          };
        end else begin
          cur_grant = grants.pop_front();
          if (cycle - cur_grant.at != XBAR_SEL_DELAY) begin
            fail($sformatf("cell %0d cycles after its grant", cycle - cur_grant.at));
          end
        end
        cell_starts.delete();
        second_starts.delete();
        cells_seen += 1 + int'(cur_grant.two);
      end
      if (verbose)
        $display(
            "%0t cell out %0d beat %0d v%0d s%0d e%0d n%0d d=%h lane 1 v%0d",
            $time,
            cur_grant.out,
            beat_in_cell,
            cell_out.valid[0],
            cell_out.sop[0],
            cell_out.eop[0],
            cell_out.nbytes[0],
            cell_out.data[0][63:0],
            cell_out.valid[1]
        );
      if (cell_out.src_port != PORT_W'(INPUT)) fail("wrong source port");
      if (cell_out.cell_valid[1] != cur_grant.two) fail("second lane does not follow the grant");
      second_beats[beat_in_cell] = lane_beat(1);
      rx_beat(cur_grant, lane_beat(0), beat_in_cell, 1'b1, cell_starts);

      // the second cell's bytes follow the first cell's
      if (beat_in_cell == CELL_BEATS - 1 && cur_grant.two) begin
        grant_rec_t second;
        second = cur_grant;
        second.need = cur_grant.second;
        for (int k = 0; k < CELL_BEATS; k++)
        rx_beat(second, second_beats[k], k, 1'b0, second_starts);
      end
      beat_in_cell <= (beat_in_cell == CELL_BEATS - 1) ? 0 : beat_in_cell + 1;
    end else if (rst_n && beat_in_cell != 0) begin
      fail("cell shorter than four beats");
      beat_in_cell <= 0;
    end else if (rst_n && cell_out.cell_valid[1]) begin
      fail("second lane without a first");
    end
  end

  // a grant that the store ignores (flushed voq) sends no cell
  always @(posedge clk) begin
    if (grants.size() != 0 && cycle - grants[0].at > XBAR_SEL_DELAY && beat_in_cell == 0 &&
        !cell_out.cell_valid[0] && rst_n) begin
      if (!quiet) fail("granted cell never sent");
      void'(grants.pop_front());
    end
  end

  // the claim of this input at each output
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] claim_req;
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_claim
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign claim_req[j][c] = credit[j].claim_req[c][INPUT];
    end
  end

  int claim_first = -1;
  int stall_first = -1;
  int stall_port = -1;

  always @(posedge clk) begin
    if (rst_n && claim_req != '0) begin
      claims_seen <= claims_seen + 1;
      if (claim_first < 0) claim_first <= cycle;
    end
    if (rst_n && stall_event != '0 && stall_first < 0) begin
      stall_first <= cycle;
      for (int j = 0; j < NUM_ROOT_PORTS; j++) if (stall_event[j]) stall_port <= j;
    end
  end

  // every tlp held when input 8 reinitializes is gone, and none may be halfway across
  always @(posedge clk) begin
    if (rst_n && depart.purge) begin
      purges++;
      if (INPUT != HOST_PORT) fail("purge from a root-port input");
      if (grants.size() != 0) fail("purge with a grant outstanding");
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (rx_busy[j]) fail($sformatf("purge cut a tlp toward %0d", j));
        foreach (pending[j][k]) lose(pending[j][k]);
        pending[j].delete();
        posted_count[j] = 0;
      end
      if (verbose) $display("%0t purge, %0d requests ended", $time, ended_serials.size());
    end
  end

  // a reset of the unit empties the store, so the model forgets it too
  task automatic model_reset();
    for (int j = 0; j < NUM_PORTS; j++) begin
      pending[j].delete();
      rx_busy[j] = 0;
      posted_count[j] = 0;
    end
    grants.delete();
    returns.delete();
    tx_q.delete();
    tx_gap.delete();
    hold_reset();
    beat_in_cell = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      charged_hdr[c]   = 0;
      charged_data[c]  = 0;
      returned_hdr[c]  = 0;
      returned_data[c] = 0;
    end
    expect_discards = 0;
    discards = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        expected[p][c]  = 0;
        discarded[p][c] = 0;
      end
    end
    ledger_reset();
  endtask

  // helpers for tests
  function automatic int pending_total();
    int n = 0;
    for (int j = 0; j < NUM_PORTS; j++) n += pending[j].size();
    return n;
  endfunction

  task automatic wait_drained(int limit = 20000);
    int start = cycle;
    while (pending_total() != 0 && cycle - start < limit) @(posedge clk);
    if (pending_total() != 0) fail($sformatf("%0d tlps never left the store", pending_total()));
    repeat (40) @(posedge clk);
    if (INPUT == HOST_PORT && depart.empty !== 1'b1) fail("input 8 still counts a request");
  endtask

  // credits returned to the ingress match what committed tlps were charged
  task automatic check_returns();
    repeat (20) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (charged_hdr[c] != returned_hdr[c] || charged_data[c] != returned_data[c]) begin
        fail($sformatf(
             "class %0d charged %0d/%0d, returned %0d/%0d",
             c,
             charged_hdr[c],
             charged_data[c],
             returned_hdr[c],
             returned_data[c]
             ));
      end
    end
  endtask

  task automatic forget_returns();
    repeat (20) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      charged_hdr[c]   = 0;
      charged_data[c]  = 0;
      returned_hdr[c]  = 0;
      returned_data[c] = 0;
    end
  endtask

  // containment flush of port p, or reinitialization when p is this input
  // tests ask for a flush and one process carries it out
  int flush_req_port = -1;
  bit flush_req_reopen;
  bit flush_busy = 0;

  task automatic flush(int p, bit reopen = 1);
    flush_req_reopen = reopen;
    flush_req_port = p;
    flush_busy = 1;
    while (flush_busy) @(posedge clk);
  endtask

  initial begin
    forever begin
      while (flush_req_port < 0) @(posedge clk);
      run_flush(flush_req_port, flush_req_reopen);
      flush_req_port = -1;
      flush_busy = 0;
    end
  end

  task automatic run_flush(int p, bit reopen);
    int start;
    @(negedge clk);

    // The flush is raised in a phase 3 that issues a grant, so the grant lands
    // in the first cycle of the flush. Earlier cells cross before that.
    if (flush_at_grant) begin
      grant_enable = 0;
      repeat (16) @(negedge clk);
      while (phase != 2'd3) @(negedge clk);
      grant_percent = 100;
      grant_enable = 1;
      flush_valid = 1;
      flush_port = PORT_W'(p);
      @(negedge clk);
      grant_enable = 0;
      if (!grant_valid_q) fail("no grant in the first cycle of the flush");
    end
    // A reinitialization raised with the block while a cell is in its second
    // beat, or in phase 2 after a two-cell grant whose cells are still being
    // read, as containment can do. The cells of earlier grants still cross,
    // so the store holds what is left once they have.
    if (flush_mid_cell && p == INPUT) begin
      bit found;
      start = cycle;
      found = 0;
      while (!found && cycle - start < 2000) begin
        @(negedge clk);
        if (flush_after_pair) begin
          found = phase == 2'd2 && grants.size() != 0 && grants[$].two && grants[$].at == cycle - 2;
        end else begin
          found = phase == 2'd1 && cell_out.cell_valid[0];
        end
      end
      if (!found) fail("no cell in flight to raise the flush with");
      flush_valid = 1;
      flush_port  = PORT_W'(p);
    end
    blocked[p] = 1;
    quiet = 1;
    repeat (12) @(posedge clk);
    // Grants toward p stopped with the block, so what the bench still holds
    // toward p, or at this input, is what the flush finds.
    for (int j = 0; j < NUM_PORTS; j++) begin
      voq_tlp queued[$];
      int partial;
      if (j != p && p != INPUT) continue;
      // the reassembly drops and counts what was half across, and the input does not
      partial = rx_busy[j] ? serial_of(rx_bytes[j]) : -1;
      rx_busy[j] = 0;
      queued = pending[j];
      pending[j].delete();
      foreach (queued[k]) begin
        voq_tlp t;
        t = queued[k];
        // pieces of a split tlp share its serial, and only the earliest is half across
        if (t.serial == partial) begin
          partial = -1;
          continue;
        end
        expect_discard(p, t.cls);
        if (verbose)
          $display("%0t flush of %0d takes serial %0d class %0d", $time, p, t.serial, t.cls);
        if (p != INPUT && t.cls == CLS_NP && INPUT != HOST_PORT) begin
          voq_tlp u;
          u = new();
          u.serial = t.serial;
          u.kind = KIND_CPL;
          u.cls = CLS_CPL;
          u.dest = INPUT;
          u.converted = 1;
          u.flush_port = p;
          ur_bytes(t, p, own_ido_en, u);
          u.arrival = arrival_next++;
          u.posted_before = posted_count[INPUT];
          pending[INPUT].push_back(u);
        end
      end
    end
    if (p == INPUT) begin
      for (int j = 0; j < NUM_PORTS; j++) posted_count[j] = 0;
    end else begin
      posted_count[p] = 0;
    end
    @(negedge clk);
    flush_valid = 1;
    flush_port = PORT_W'(p);
    start = cycle;
    while (!contain.flush_done[INPUT] && cycle - start < 20000) @(posedge clk);
    if (!contain.flush_done[INPUT]) fail("flush never finished");

    repeat (4) @(posedge clk);
    @(negedge clk);
    flush_valid = 0;
    repeat (8) @(posedge clk);
    if (p == INPUT) forget_returns();
    @(negedge clk);
    if (reopen) blocked[p] = 0;
    repeat (8) @(posedge clk);
    quiet = 0;
  endtask

  task automatic check_discards();
    repeat (8) @(posedge clk);
    if (discards != expect_discards) begin
      fail($sformatf("%0d discards counted, %0d expected", discards, expect_discards));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (discarded[p][c] != expected[p][c]) begin
          fail($sformatf(
               "port %0d class %0d: %0d discards counted, %0d expected",
               p,
               c,
               discarded[p][c],
               expected[p][c]
               ));
        end
      end
    end
  endtask

  // Two bits of one 72-bit lane in every bank 0 word, so every cell read
  // from bank 0 has an uncorrectable lane until it is written again.
  task automatic corrupt_bank0();
    for (int a = 0; a < 256; a++) begin
      dut.g_bank[0].u_bank.u_ram.g_macro.g_group[0].g_row[0].g_column[0].u_macro.g_cell.u_cell.mem[a][1:0] ^= 2'b11;
      dut.g_bank[0].u_bank.u_ram.g_macro.g_group[0].g_row[1].g_column[0].u_macro.g_cell.u_cell.mem[a][1:0] ^= 2'b11;
    end
  endtask

  task automatic finish();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
  endtask

endmodule
