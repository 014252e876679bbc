module wk_switch_out_tb;
  import wk_pkg::*;
  import wk_reg_pkg::*;
  import wk_switch_out_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_CYCLES = 40000;

  logic clk;
  logic rst_n;
  int cycle;
  string test;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: %0s, watchdog at cycle %0d", test, cycle);
  end

  // interfaces
  wk_xbar_cfg_if xcfg ();
  wk_cell_if xin[NUM_PORTS] ();
  wk_cell_if xout[NUM_PORTS] ();
  wk_credit_if credit[NUM_PORTS] ();
  wk_tlp_if mid[NUM_PORTS] ();
  wk_tlp_if link[NUM_ROOT_PORTS] ();
  wk_reasm_ledger_if rl[NUM_PORTS] ();
  wk_contain_if contain ();
  wk_discard_if discard[NUM_PORTS] ();
  wk_scrub_if scrub[2*NUM_PORTS] ();
  wk_err_if reasm_err[NUM_PORTS] ();
  wk_err_if egress_err[NUM_ROOT_PORTS] ();
  wk_discard_if egress_discard[NUM_ROOT_PORTS] ();
  wk_err_if quota_err ();
  wk_fc_if fc[NUM_ROOT_PORTS] ();
  logic [NUM_ROOT_PORTS-1:0] fc_init_done;

  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_fc_init_done
    assign fc_init_done[port] = fc[port].init_done;
  end

  wk_port_cfg_if pcfg[NUM_ROOT_PORTS] ();

  logic [NUM_CLASSES-1:0] host_ready;

  // tlps dropped at the egress mps check, counted by kind
  int egress_counted[NUM_ROOT_PORTS][NUM_DISCARD_KINDS];

  // design
  wk_xbar u_xbar (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (xcfg),
      .in   (xin),
      .out  (xout)
  );

  // test-side copies of what the scheduler and checks look at
  wk_credit_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] avail_seen;
  logic        [NUM_PORTS-1:0]                  pool_ok_seen;
  logic        [NUM_PORTS-1:0]                  pool_two_seen;
  logic        [NUM_PORTS-1:0][  POOL_CELL_W:0] pool_left;
  logic        [NUM_PORTS-1:0][  POOL_CELL_W:0] pool_free;
  logic        [NUM_PORTS-1:0]                  reasm_done_seen;
  logic        [NUM_PORTS-1:0]                  discard_valid;
  logic        [NUM_PORTS-1:0][     PORT_W-1:0] discard_port;
  wk_discard_e [NUM_PORTS-1:0]                  discard_kind;
  int                                           reserved_hdr    [NUM_ROOT_PORTS] [NUM_CLASSES];
  int                                           reserved_data   [NUM_ROOT_PORTS] [NUM_CLASSES];
  int                                           quota_hdr       [   NUM_CLASSES];
  int                                           quota_data      [   NUM_CLASSES];

  // test-side drivers
  typedef struct packed {
    logic                cell_valid;
    logic                valid;
    logic [BEAT_W-1:0]   data;
    logic                sop;
    logic                eop;
    logic [NBYTES_W-1:0] nbytes;
    wk_mps_e             split;
    logic                uerr;
    logic                kill;
  } drive_t;

  drive_t [NUM_PORTS-1:0][XBAR_LANES-1:0] drive;
  logic [NUM_PORTS-1:0] rsv_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] rsv_src;
  wk_need_t [NUM_PORTS-1:0] rsv_need;
  wk_need_t [NUM_PORTS-1:0] rsv_need_second;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] claim_req;
  logic [2*NUM_PORTS-1:0] scrub_req;
  logic [2*NUM_PORTS-1:0] scrub_acks;
  logic [2*NUM_PORTS-1:0] scrub_sbes;
  logic [2*NUM_PORTS-1:0] scrub_dbes;
  logic [2*NUM_PORTS-1:0][8:0] scrub_addrs;
  wk_mps_e [NUM_ROOT_PORTS-1:0] mps_cfg;
  logic [NUM_ROOT_PORTS-1:0] rcb128_cfg;

  // link partners
  logic [NUM_ROOT_PORTS-1:0] link_up;
  int ready_percent[NUM_ROOT_PORTS];
  logic [NUM_ROOT_PORTS-1:0] returns_on;
  logic [NUM_ROOT_PORTS-1:0][NUM_CLASSES-1:0] hdr_inf;
  logic [NUM_ROOT_PORTS-1:0][NUM_CLASSES-1:0] data_inf;
  int init_hdr[NUM_ROOT_PORTS][NUM_CLASSES];
  int init_data[NUM_ROOT_PORTS][NUM_CLASSES];
  logic [NUM_ROOT_PORTS-1:0] bogus_update;
  logic [NUM_ROOT_PORTS-1:0] settled;
  int headroom_hdr[NUM_ROOT_PORTS][NUM_CLASSES];
  int headroom_data[NUM_ROOT_PORTS][NUM_CLASSES];
  int link_received[NUM_ROOT_PORTS];
  int link_data_total[NUM_ROOT_PORTS];

  // host bridge stand-in
  logic [NUM_CLASSES-1:0] host_stall;
  int host_percent;
  int host_received[NUM_CLASSES];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    for (genvar lane = 0; lane < XBAR_LANES; lane++) begin : g_lane
      assign xin[port].cell_valid[lane] = drive[port][lane].cell_valid;
      assign xin[port].valid[lane] = drive[port][lane].valid;
      assign xin[port].data[lane] = drive[port][lane].data;
      assign xin[port].sop[lane] = drive[port][lane].sop;
      assign xin[port].eop[lane] = drive[port][lane].eop;
      assign xin[port].nbytes[lane] = drive[port][lane].nbytes;
      assign xin[port].split[lane] = drive[port][lane].split;
      assign xin[port].uerr[lane] = drive[port][lane].uerr;
      assign xin[port].kill[lane] = drive[port][lane].kill;
    end
    assign xin[port].src_port = PORT_W'(port);

    assign credit[port].rsv_valid = rsv_valid[port];
    assign credit[port].rsv_src = rsv_src[port];
    assign credit[port].rsv_need = rsv_need[port];
    assign credit[port].rsv_need_second = rsv_need_second[port];
    assign credit[port].claim_req = claim_req[port];
    assign credit[port].blocked = contain.blocked[port];
    assign credit[port].held = contain.blocked[port];
    assign contain.held[port] = contain.blocked[port];
    assign credit[port].peer_np = credit[port].avail[CLS_NP];

    assign avail_seen[port] = credit[port].avail;
    assign pool_ok_seen[port] = credit[port].pool_ok;
    assign pool_two_seen[port] = credit[port].pool_two;

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign scrub[2*port+bank].req   = scrub_req[2*port+bank];
      assign scrub_acks[2*port+bank]  = scrub[2*port+bank].ack;
      assign scrub_addrs[2*port+bank] = scrub[2*port+bank].addr;
      assign scrub_sbes[2*port+bank]  = scrub[2*port+bank].sbe || scrub[2*port+bank].rd_sbe;
      assign scrub_dbes[2*port+bank]  = scrub[2*port+bank].dbe;
    end

    wk_reasm #(
        .OUTPUT(port)
    ) u_reasm (
        .clk       (clk),
        .rst_n     (rst_n),
        .cell_in   (xout[port]),
        .xcfg      (xcfg),
        .credit    (credit[port]),
        .tlp_out   (mid[port]),
        .host_ready(host_ready),
        .ledger    (rl[port]),
        .contain   (contain),
        .discard   (discard[port]),
        .scrub     (scrub[2*port+:2]),
        .err       (reasm_err[port])
    );

    assign pool_left[port] = u_reasm.available_q;
    assign pool_free[port] = u_reasm.free_count;
    assign reasm_done_seen[port] = contain.reasm_done[port];
    assign discard_valid[port] = discard[port].valid;
    assign discard_port[port] = discard[port].port;
    assign discard_kind[port] = discard[port].kind;

    if (port < NUM_ROOT_PORTS) begin : g_root
      assign pcfg[port].mps = mps_cfg[port];
      assign pcfg[port].rcb_128 = rcb128_cfg[port];

      wk_tl_egress #(
          .PORT(port)
      ) u_egress (
          .clk    (clk),
          .rst_n  (rst_n),
          .tlp_in (mid[port]),
          .tlp_out(link[port]),
          .fc     (fc[port]),
          .credit (credit[port]),
          .cfg    (pcfg[port]),
          .ledger (rl[port]),
          .contain(contain),
          .err    (egress_err[port]),
          .discard(egress_discard[port])
      );

      /* verilator lint_off BLKSEQ */
      always @(negedge clk) begin
        if (rst_n && egress_discard[port].valid) begin
          if (egress_discard[port].port != PORT_W'(port)) begin
            $error("egress %0d: discard reported for port %0d", port, egress_discard[port].port);
          end
          egress_counted[port][egress_discard[port].kind]++;
        end
      end
      /* verilator lint_on BLKSEQ */

      for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
        assign reserved_hdr[port][cls]  = int'(u_egress.g_class[cls].u_hdr.reserved_q);
        assign reserved_data[port][cls] = int'(u_egress.g_class[cls].u_data.reserved_q);
      end

      wk_switch_out_link #(
          .PORT(port)
      ) u_link (
          .clk          (clk),
          .rst_n        (rst_n),
          .tlp          (link[port]),
          .fc           (fc[port]),
          .link_up      (link_up[port]),
          .ready_percent(ready_percent[port]),
          .returns_on   (returns_on[port]),
          .hdr_inf      (hdr_inf[port]),
          .data_inf     (data_inf[port]),
          .init_hdr     (init_hdr[port]),
          .init_data    (init_data[port]),
          .bogus_update (bogus_update[port]),
          .settled      (settled[port]),
          .headroom_hdr (headroom_hdr[port]),
          .headroom_data(headroom_data[port]),
          .received     (link_received[port]),
          .data_total   (link_data_total[port])
      );
    end else begin : g_host
      wk_reasm_quota u_quota (
          .clk   (clk),
          .rst_n (rst_n),
          .credit(credit[port]),
          .ledger(rl[port]),
          .err   (quota_err)
      );

      for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
        assign quota_hdr[cls]  = int'(u_quota.left_q[cls]);
        assign quota_data[cls] = int'(credit[HOST_PORT].avail[cls].data);
      end

      wk_switch_out_host u_host (
          .clk          (clk),
          .rst_n        (rst_n),
          .tlp          (mid[port]),
          .host_ready   (host_ready),
          .stall        (host_stall),
          .ready_percent(host_percent),
          .received     (host_received)
      );
    end
  end

  // assertions
  `include "wk_reasm_chk_bind.svh"
  `include "wk_tl_egress_chk_bind.svh"
  `include "wk_tl_egress_field_chk_bind.svh"

  bind wk_ram_1rw wk_ram_1rw_upset #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_upset ();

  // the models act on the falling edge with blocking assignments
  /* verilator lint_off BLKSEQ */

  // scheduler and input stores
  logic [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + 1'b1;
  end

  cell_c voq            [NUM_PORTS] [        NUM_PORTS] [$];
  cell_c in_flight      [NUM_PORTS] [                $];
  cell_c in_second      [NUM_PORTS] [                $];
  int    in_start       [NUM_PORTS] [                $];
  int    pair_percent;
  int    pairs_granted;
  int    seq_next       [NUM_PORTS] [        NUM_PORTS];
  bit    in_block       [NUM_PORTS];
  bit    out_block      [NUM_PORTS];
  int    grant_percent;
  int    next_src       [NUM_PORTS];
  cell_c next_cell      [NUM_PORTS];
  cell_c next_second    [NUM_PORTS];
  bit    next_valid     [NUM_PORTS];
  int    uerr_percent;
  int    kill_percent;
  int    discard_seen   [NUM_PORTS];
  int    discard_counted[NUM_PORTS] [NUM_DISCARD_KINDS];
  int    err_seen       [NUM_PORTS] [          NUM_ERR];

  function automatic bit fits(input cell_c entry, input wk_credit_t credit_left);
    return (credit_left.hdr_inf || entry.need_hdr <= int'(credit_left.hdr)) &&
        (credit_left.data_inf || entry.need_data <= int'(credit_left.data));
  endfunction

  // a second cell of the same class, continuing a tlp or starting ones that fit with the first
  function automatic bit pair_fits(input cell_c first, input cell_c second,
                                   input wk_credit_t credit_left);
    int hdr;
    int data;
    if (second.cls != first.cls) return 0;
    // the departure check kills only on lane 0
    foreach (second.kill[beat]) if (second.kill[beat]) return 0;
    hdr  = (first.first ? first.need_hdr : 0) + (second.first ? second.need_hdr : 0);
    data = (first.first ? first.need_data : 0) + (second.first ? second.need_data : 0);
    return (credit_left.hdr_inf || hdr <= int'(credit_left.hdr)) &&
        (credit_left.data_inf || data <= int'(credit_left.data));
  endfunction

  task automatic decide();
    bit used[NUM_PORTS];
    int order[$];
    int candidates[$];
    for (int port = 0; port < NUM_PORTS; port++) begin
      used[port] = 0;
      next_valid[port] = 0;
      order.push_back(port);
    end
    order.shuffle();
    foreach (order[k]) begin
      int dst;
      dst = order[k];
      if (out_block[dst] || !pool_ok_seen[dst] || urand(1, 100) > grant_percent) continue;
      candidates.delete();
      for (int src = 0; src < NUM_PORTS; src++) begin
        if (!used[src] && !in_block[src] && voq[src][dst].size() > 0) begin
          if (!voq[src][dst][0].first || fits(
                  voq[src][dst][0], avail_seen[dst][voq[src][dst][0].cls]
              ))
            candidates.push_back(src);
        end
      end
      if (candidates.size() > 0) begin
        int src;
        src = candidates[urand(0, candidates.size()-1)];
        used[src] = 1;
        next_valid[dst] = 1;
        next_src[dst] = src;
        next_cell[dst] = voq[src][dst].pop_front();
        next_cell[dst].granted = 1;
        next_second[dst] = null;
        if (voq[src][dst].size() > 0 && pool_two_seen[dst] && urand(
                1, 100
            ) <= pair_percent && pair_fits(
                next_cell[dst], voq[src][dst][0], avail_seen[dst][next_cell[dst].cls]
            )) begin
          next_second[dst] = voq[src][dst].pop_front();
          next_second[dst].granted = 1;
        end
      end
    end
  endtask

  // reset is driven here so that the grant of the first cycle after it is not a race
  logic hold_reset;
  bit   reset_grant;
  bit   first_grant;

  always @(negedge clk) begin
    rst_n = !hold_reset;
    xcfg.sel_valid = '0;
    rsv_valid = '0;
    rsv_need_second = '0;
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        next_valid[port] = 0;
        in_flight[port].delete();
        in_second[port].delete();
        in_start[port].delete();
      end
    end else begin
      if (reset_grant && pool_ok_seen[HOST_PORT]) begin
        next_valid[HOST_PORT] = 1;
        reset_grant = 0;
        first_grant = 1;
      end
      // grants and reservations in phase 0, decided in phase 3
      if (phase_q == 2'd0) begin
        for (int dst = 0; dst < NUM_PORTS; dst++) begin
          if (next_valid[dst]) begin
            cell_c entry;
            entry = next_cell[dst];
            xcfg.sel_valid[dst] = 1'b1;
            xcfg.sel_src[dst] = PORT_W'(next_src[dst]);
            rsv_valid[dst] = 1'b1;
            rsv_src[dst] = PORT_W'(next_src[dst]);
            rsv_need[dst] = '{
                valid: 1'b1,
                cont: !entry.first,
                cls: entry.cls,
                hdr: entry.first ? HDR_CREDIT_W'(entry.need_hdr) : '0,
                data: entry.first ? DATA_CREDIT_W'(entry.need_data) : '0
            };
            if (next_second[dst] != null) begin
              cell_c second;
              second = next_second[dst];
              rsv_need_second[dst] = '{
                  valid: 1'b1,
                  cont: !second.first,
                  cls: second.cls,
                  hdr: second.first ? HDR_CREDIT_W'(second.need_hdr) : '0,
                  data: second.first ? DATA_CREDIT_W'(second.need_data) : '0
              };
              pairs_granted++;
            end
            in_flight[next_src[dst]].push_back(entry);
            in_second[next_src[dst]].push_back(next_second[dst]);
            in_start[next_src[dst]].push_back(cycle + XBAR_SEL_DELAY);
            next_second[dst] = null;
            next_valid[dst]  = 0;
          end
        end
      end
      if (phase_q == 2'd3) decide();
    end

    // cells into the crossbar
    for (int src = 0; src < NUM_PORTS; src++) begin
      drive[src] = '0;
      if (in_flight[src].size() > 0 && cycle >= in_start[src][0]) begin
        cell_c entry;
        int beat;
        entry = in_flight[src][0];
        beat = cycle - in_start[src][0];
        drive[src][0] = '{
            cell_valid: 1'b1,
            valid: entry.valid[beat],
            data: entry.data[beat],
            sop: entry.sop[beat],
            eop: entry.eop[beat],
            nbytes: entry.nbytes[beat],
            split: entry.split,
            uerr: entry.uerr[beat],
            kill: entry.kill[beat]
        };
        if (in_second[src][0] != null) begin
          entry = in_second[src][0];
          drive[src][1] = '{
              cell_valid: 1'b1,
              valid: entry.valid[beat],
              data: entry.data[beat],
              sop: entry.sop[beat],
              eop: entry.eop[beat],
              nbytes: entry.nbytes[beat],
              split: entry.split,
              uerr: entry.uerr[beat],
              kill: entry.kill[beat]
          };
        end
        if (beat == CELL_BEATS - 1) begin
          void'(in_flight[src].pop_front());
          void'(in_second[src].pop_front());
          void'(in_start[src].pop_front());
        end
      end
    end
  end

  // observed events
  logic [NUM_PORTS-1:0][NUM_ERR-1:0] err_pulse;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_err
    if (port < NUM_ROOT_PORTS) begin : g_root
      assign err_pulse[port] = reasm_err[port].event_pulse | egress_err[port].event_pulse;
    end else begin : g_host
      assign err_pulse[port] = reasm_err[port].event_pulse | quota_err.event_pulse;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (contain.discard_pulse[port]) discard_seen[port]++;
        if (discard_valid[port]) begin
          if (discard_port[port] >= PORT_W'(NUM_PORTS) ||
              int'(discard_kind[port]) >= NUM_DISCARD_KINDS) begin
            $error("output %0d: discard reported for port %0d kind %0d", port, discard_port[port],
                   discard_kind[port]);
          end else begin
            discard_counted[discard_port[port]][discard_kind[port]]++;
          end
        end
        for (int bit_index = 0; bit_index < NUM_ERR; bit_index++) begin
          if (err_pulse[port][bit_index]) err_seen[port][bit_index]++;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // the tasks act on the falling edge with blocking assignments and take whole ints
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  // output 8 quotas in pool cells as documented for the host port, and the credits
  // that a full quota shows to the inputs (C headers and 4C - 10 data credits)
  localparam int HOST_QUOTA_CELLS[NUM_CLASSES] = '{48, 32, 48};
  localparam int HOST_QUOTA_HDR[NUM_CLASSES] = '{48, 32, 48};
  localparam int HOST_QUOTA_DATA[NUM_CLASSES] = '{182, 118, 182};

  int seed;

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic defaults();
    sb = new();
    grant_percent = 100;
    pair_percent = 0;
    pairs_granted = 0;
    uerr_percent = 0;
    kill_percent = 0;
    host_stall = '0;
    host_percent = 90;
    claim_req = '0;
    scrub_req = '0;
    bogus_update = '0;
    contain.contained = '0;
    contain.blocked = '0;
    contain.flush_valid = 1'b0;
    contain.flush_port = '0;
    contain.flush_done = '0;
    contain.reasm_valid = 1'b0;
    contain.reasm_force = 1'b0;
    contain.reasm_port = '0;
    contain.tags_valid = 1'b0;
    contain.tags_port = '0;
    contain.tags_done = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      in_block[port] = 0;
      out_block[port] = 0;
      discard_seen[port] = 0;
      for (int kind = 0; kind < NUM_DISCARD_KINDS; kind++) begin
        discard_counted[port][kind] = 0;
        if (port < NUM_ROOT_PORTS) egress_counted[port][kind] = 0;
      end
      for (int bit_index = 0; bit_index < NUM_ERR; bit_index++) err_seen[port][bit_index] = 0;
      for (int dst = 0; dst < NUM_PORTS; dst++) seq_next[port][dst] = 0;
    end
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      mps_cfg[port] = MPS_256;
      rcb128_cfg[port] = 1'b0;
      link_up[port] = 1'b1;
      ready_percent[port] = 100;
      returns_on[port] = 1'b1;
      hdr_inf[port] = '0;
      data_inf[port] = '0;
      init_hdr[port][CLS_P] = 32;
      init_data[port][CLS_P] = 512;
      init_hdr[port][CLS_NP] = 32;
      init_data[port][CLS_NP] = 32;
      init_hdr[port][CLS_CPL] = 32;
      init_data[port][CLS_CPL] = 512;
      sb.rcb_bytes[port] = 64;
    end
  endtask

  task automatic reset_dut();
    hold_reset = 1'b1;
    wait_cycles(6);
    hold_reset = 1'b0;
    wait_cycles(1);
  endtask

  // tlps larger than the mps that their egress has now
  bit over_mps = 0;

  function automatic int rcb_of(input int dst);
    return (dst < NUM_ROOT_PORTS && rcb128_cfg[dst]) ? 128 : 64;
  endfunction

  // a tlp into the store of its input, if the output's credits can ever take it
  function automatic tlp_c generate_tlp(input int src, input int dst, input kind_e kind,
                                        input int len_dw, input bit four_dw, input bit digest,
                                        input int offset);
    tlp_c t;
    int   need_hdr;
    int   need_data;
    int   pack_hdr;
    int   pack_data;
    bit   host;
    host = dst == HOST_PORT;
    // the inputs cut writes and completions to the mps of their egress
    if (!host && !over_mps && (kind == KIND_MWR || kind == KIND_CPLD) &&
        len_dw > (32 << int'(mps_cfg[dst]))) begin
      len_dw = 32 << int'(mps_cfg[dst]);
    end
    t = make_tlp(kind, src, dst, seq_next[src][dst], len_dw, four_dw, digest, offset);
    t.split = (host || over_mps) ? MPS_512 : mps_cfg[dst];
    t.rejected = over_mps && !host && t.len_dw() > (32 << int'(mps_cfg[dst]));
    credit_model(t, rcb_of(dst), host, need_hdr, need_data);
    if (host) begin
      pack_hdr  = HOST_QUOTA_HDR[t.cls];
      pack_data = HOST_QUOTA_DATA[t.cls];
    end else begin
      pack_hdr  = hdr_inf[dst][t.cls] ? 255 : init_hdr[dst][t.cls];
      pack_data = data_inf[dst][t.cls] ? 4095 : init_data[dst][t.cls];
    end
    if (need_hdr > pack_hdr || need_data > pack_data) return null;
    seq_next[src][dst]++;
    begin
      cell_c cells[$];
      cells = enqueue(
          voq[src][dst].size() > 0 ? voq[src][dst][$] : null,
          t,
          need_hdr,
          need_data,
          pack_hdr,
          pack_data
      );
      foreach (cells[k]) voq[src][dst].push_back(cells[k]);
    end
    sb.add(t);
    return t;
  endfunction

  // a tlp that will go missing, and the counter that takes it
  function automatic void mark(input tlp_c t, input bit drop, input int port,
                               input wk_discard_e kind);
    if (drop) t.discard = 1;
    else t.corrupt = 1;
    t.count_port = port;
    t.count_kind = kind;
  endfunction

  // a flagged beat in the tail cell discards every tlp that has a beat there
  function automatic void flag_tail(input int src, input int dst);
    cell_c entry;
    entry = voq[src][dst][$];
    entry.uerr[urand(0, entry.used-1)] = 1'b1;
    entry.packable = 0;
    foreach (entry.tlps[k]) mark(entry.tlps[k], 1, src, DISCARD_UNCORR);
  endfunction

  // a host request whose tag ended while it was queued crosses with the kill flag on its start
  // beat, is dropped at the output and counted against the host port. Host requests fit one
  // cell, so the request is the last one to start in the tail cell.
  function automatic void kill_tail(input int src, input int dst);
    cell_c entry;
    entry = voq[src][dst][$];
    for (int beat = entry.used - 1; beat >= 0; beat--) begin
      if (entry.sop[beat]) begin
        entry.kill[beat] = 1'b1;
        break;
      end
    end
    mark(entry.tlps[$], 1, HOST_PORT, DISCARD_NONPOSTED);
  endfunction

  function automatic tlp_c random_tlp(input int src, input int dst);
    kind_e kind;
    int pick;
    int len_dw;
    tlp_c t;
    t = null;
    while (t == null) begin
      pick = urand(1, 100);
      if (pick <= 35) kind = KIND_MWR;
      else if (pick <= 50) kind = KIND_MRD;
      else if (pick <= 75) kind = KIND_CPLD;
      else if (pick <= 80) kind = KIND_CPL;
      else if (pick <= 85) kind = KIND_MSG;
      else if (pick <= 90) kind = KIND_MSGD;
      else kind = KIND_CFGWR;
      len_dw = (urand(0, 1) == 1) ? urand(1, 12) : urand(1, 128);
      if (kind == KIND_MSGD) len_dw = urand(1, 8);
      t = generate_tlp(
          src,
          dst,
          kind,
          len_dw,
          1'(urand(
              0, 1
          )),
          urand(
              0, 7
          ) == 0,
          (kind == KIND_MWR || kind == KIND_MRD) ? urand(
              0, 1024 - len_dw
          ) : urand(
              0, 127)
      );
    end
    if (uerr_percent > 0 && urand(1, 100) <= uerr_percent) flag_tail(src, dst);
    else if (kill_percent > 0 && src == HOST_PORT && dst < NUM_ROOT_PORTS && t.cls == CLS_NP &&
             t.nbeats() <= CELL_BEATS &&
             urand(
            1, 100
        ) <= kill_percent) begin
      kill_tail(src, dst);
    end
    return t;
  endfunction

  function automatic int queued_cells();
    int count;
    count = 0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dst = 0; dst < NUM_PORTS; dst++) count += voq[src][dst].size();
    end
    return count;
  endfunction

  // random traffic between the given inputs and outputs, fed as the stores drain
  task automatic traffic(input int count, input logic [NUM_PORTS-1:0] srcs,
                         input logic [NUM_PORTS-1:0] dsts);
    int made;
    made = 0;
    while (made < count) begin
      int src;
      int dst;
      if (queued_cells() > 300) begin
        wait_cycles(4);
        continue;
      end
      src = urand(0, NUM_PORTS - 1);
      dst = urand(0, NUM_PORTS - 1);
      if (!srcs[src] || !dsts[dst]) continue;
      void'(random_tlp(src, dst));
      made++;
      if (made % 16 == 0) wait_cycles(1);
    end
  endtask

  function automatic bit quiet();
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (in_flight[src].size() > 0) return 0;
      for (int dst = 0; dst < NUM_PORTS; dst++) if (voq[src][dst].size() > 0) return 0;
    end
    for (int dst = 0; dst < NUM_PORTS; dst++) if (sb.pending(dst) > 0) return 0;
    return 1;
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while (!quiet()) begin
      wait_cycles(1);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        for (int dst = 0; dst < NUM_PORTS; dst++) begin
          $display("output %0d: %0d tlps pending, pool %0d free", dst, sb.pending(dst),
                   pool_left[dst]);
        end
        $fatal(1, "TEST FAILED: %0s, traffic did not drain", test);
      end
    end
    wait_cycles(200);
  endtask

  // every pool empty, every reservation returned, and the credits back where they started
  task automatic check_idle();
    int waited;
    waited = 0;
    while (settled != '1 && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(20);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pool_left[port] != (POOL_CELL_W + 1)'(POOL_CELLS) ||
          pool_free[port] != (POOL_CELL_W + 1)'(POOL_CELLS)) begin
        sb.fail($sformatf(
                "output %0d: pool not empty when idle (%0d left, %0d free)",
                port,
                pool_left[port],
                pool_free[port]
                ));
      end
    end
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      if (!settled[port]) sb.fail($sformatf("port %0d: partner still owes credits", port));
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (reserved_hdr[port][cls] != 0 || reserved_data[port][cls] != 0) begin
          sb.fail($sformatf(
                  "port %0d class %0d: %0d/%0d credits still reserved",
                  port,
                  cls,
                  reserved_hdr[port][cls],
                  reserved_data[port][cls]
                  ));
        end
        if (avail_seen[port][cls].hdr_inf != hdr_inf[port][cls] ||
            (!hdr_inf[port][cls] && int'(avail_seen[port][cls].hdr) != init_hdr[port][cls])) begin
          sb.fail($sformatf(
                  "port %0d class %0d: %0d header credits when idle, %0d expected",
                  port,
                  cls,
                  avail_seen[port][cls].hdr,
                  init_hdr[port][cls]
                  ));
        end
        if (avail_seen[port][cls].data_inf != data_inf[port][cls] ||
            (!data_inf[port][cls] && int'(avail_seen[port][cls].data) != init_data[port][cls]))
        begin
          sb.fail($sformatf(
                  "port %0d class %0d: %0d data credits when idle, %0d expected",
                  port,
                  cls,
                  avail_seen[port][cls].data,
                  init_data[port][cls]
                  ));
        end
      end
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (int'(avail_seen[HOST_PORT][cls].hdr) != HOST_QUOTA_HDR[cls] ||
          int'(avail_seen[HOST_PORT][cls].data) != HOST_QUOTA_DATA[cls]) begin
        sb.fail($sformatf(
                "output 8 class %0d: quota %0d/%0d when idle",
                cls,
                avail_seen[HOST_PORT][cls].hdr,
                avail_seen[HOST_PORT][cls].data
                ));
      end
    end
  endtask

  // errors the test did not ask for
  task automatic check_errors(input int expect_uncorr[NUM_PORTS], input int expect_fc[NUM_PORTS]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bit_index = 0; bit_index < NUM_ERR; bit_index++) begin
        int want;
        want = 0;
        if (bit_index == int'(ERR_UNCORR_INTERNAL)) want = expect_uncorr[port];
        if (bit_index == int'(ERR_FC_PROTOCOL)) want = expect_fc[port];
        if (err_seen[port][bit_index] != want) begin
          sb.fail($sformatf(
                  "output %0d: error %0d raised %0d times, %0d expected",
                  port,
                  bit_index,
                  err_seen[port][bit_index],
                  want
                  ));
        end
      end
    end
  endtask

  // every tlp that went missing was counted once, against the right port and kind
  task automatic check_discards();
    sb.finish();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_DISCARD_KINDS; kind++) begin
        if (discard_counted[port][kind] != sb.counted[port][kind]) begin
          sb.fail($sformatf(
                  "port %0d kind %0d: %0d discards counted, %0d expected",
                  port,
                  kind,
                  discard_counted[port][kind],
                  sb.counted[port][kind]
                  ));
        end
      end
    end
  endtask

  task automatic no_errors();
    int none[NUM_PORTS];
    for (int port = 0; port < NUM_PORTS; port++) none[port] = 0;
    check_errors(none, none);
  endtask

  // containment step 3 for one port, as the containment unit runs it
  task automatic contain_port(input int port);
    int waited;
    contain.reasm_valid = 1'b1;
    contain.reasm_port = PORT_W'(port);
    waited = 0;
    while (reasm_done_seen != '1) begin
      wait_cycles(1);
      waited++;
      if (waited > 5000) $fatal(1, "TEST FAILED: %0s, reassembly step never finished", test);
    end
    wait_cycles(3);
    contain.reasm_valid = 1'b0;
    wait_cycles(2);
    if (reasm_done_seen != '0) sb.fail("reasm_done held after reasm_valid dropped");
  endtask

  // what a flush at the inputs leaves: unsent tlps vanish, started ones die at reassembly
  task automatic flush_stores(input int port);
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dst = 0; dst < NUM_PORTS; dst++) begin
        if (src != port && dst != port) continue;
        while (voq[src][dst].size() > 0) begin
          cell_c entry;
          entry = voq[src][dst].pop_front();
          foreach (entry.tlps[k]) begin
            if (entry.first || k > 0) begin
              foreach (sb.expected[src][dst][n]) begin
                if (sb.expected[src][dst][n] == entry.tlps[k]) begin
                  sb.expected[src][dst].delete(n);
                  break;
                end
              end
            end else begin
              mark(entry.tlps[k], 1, port, wk_discard_e'(entry.tlps[k].cls));
            end
          end
        end
      end
    end
  endtask

  // a double-bit error in one pool word
  task automatic upset(input int output_port, input int bank, input int word, input int count);
    for (int k = 0; k < count; k++) begin
      case (output_port * 2 + bank)
        2: g_out[1].u_reasm.u_bank0.u_ram.u_upset.flip(word, k);
        3: g_out[1].u_reasm.u_bank1.u_ram.u_upset.flip(word, k);
        4: g_out[2].u_reasm.u_bank0.u_ram.u_upset.flip(word, k);
        5: g_out[2].u_reasm.u_bank1.u_ram.u_upset.flip(word, k);
        16: g_out[8].u_reasm.u_bank0.u_ram.u_upset.flip(word, k);
        17: g_out[8].u_reasm.u_bank1.u_ram.u_upset.flip(word, k);
        default: $fatal(1, "no upset hook for output %0d bank %0d", output_port, bank);
      endcase
    end
  endtask

  function automatic bit crossed();
    for (int src = 0; src < NUM_PORTS; src++) if (in_flight[src].size() > 0) return 0;
    return 1;
  endfunction

  // every granted cell has crossed and settled in its pool
  task automatic wait_until_sent();
    int waited;
    waited = 0;
    while (queued_cells() > 0 || !crossed()) begin
      wait_cycles(1);
      waited++;
      if (waited > 4000) $fatal(1, "TEST FAILED: %0s, cells were never granted", test);
    end
    wait_cycles(40);
  endtask

  task automatic finish_test();
    sb.finish();
    $display("%0s: delivered %p, nullified %p, lost %p, link tlps %p, host %p, %0d cycles", test,
             sb.delivered, sb.nullified, sb.lost, link_received, host_received, cycle);
    if (sb.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0s, %0d errors", test, sb.errors);
    end
  endtask

  // tests
  task automatic test_random();
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      mps_cfg[port] = wk_mps_e'(urand(0, 2));
      rcb128_cfg[port] = 1'(urand(0, 1));
      sb.rcb_bytes[port] = rcb_of(port);
      ready_percent[port] = urand(40, 100);
      if (urand(0, 1) == 1) begin
        hdr_inf[port][CLS_CPL]  = 1'b1;
        data_inf[port][CLS_CPL] = 1'b1;
      end
    end
    grant_percent = 90;
    reset_dut();
    fork
      traffic(3000, '1, '1);
      begin
        repeat (60) begin
          wait_cycles(urand(50, 300));
          host_stall = NUM_CLASSES'(urand(0, 7));
        end
        host_stall = '0;
      end
    join
    host_stall = '0;
    drain();
    check_idle();
    check_discards();
    no_errors();
  endtask

  // Tlps written before the mps was lowered are dropped at the egress and
  // counted as discards of their class without an error, their credits come
  // back to the ledger, and the rest pass.
  task automatic test_mps_discard();
    int expect_rejected[NUM_PORTS];
    int expect_dropped[NUM_ROOT_PORTS][NUM_DISCARD_KINDS];
    mps_cfg = {MPS_512, MPS_256, MPS_128, MPS_512, MPS_256, MPS_128, MPS_256, MPS_128};
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      init_data[port][CLS_P]   = 1024;
      init_data[port][CLS_CPL] = 1024;
    end
    for (int port = 0; port < NUM_PORTS; port++) expect_rejected[port] = 0;
    foreach (expect_dropped[port, kind]) expect_dropped[port][kind] = 0;
    reset_dut();
    for (int k = 0; k < 600; k++) begin
      int src;
      int dst;
      int len_dw;
      kind_e kind;
      tlp_c t;
      src = urand(0, NUM_PORTS - 1);
      dst = urand(0, NUM_ROOT_PORTS - 1);
      kind = (urand(0, 1) == 1) ? KIND_MWR : KIND_CPLD;
      len_dw = urand(0, 3) == 0 ? urand(1, 40) : urand(24, 128);
      over_mps = urand(0, 3) == 0;
      t = generate_tlp(
          src,
          dst,
          kind,
          len_dw,
          1'(urand(
              0, 1
          )),
          urand(
              0, 5
          ) == 0,
          kind == KIND_MWR ? urand(
              0, 1024 - len_dw
          ) : urand(
              0, 127)
      );
      if (t != null && t.rejected) begin
        wk_discard_e dropped_kind = (kind == KIND_MWR) ? DISCARD_POSTED : DISCARD_COMPLETION;
        expect_rejected[dst]++;
        expect_dropped[dst][dropped_kind]++;
      end
      while (queued_cells() > 300) wait_cycles(4);
      if (k % 8 == 0) wait_cycles(1);
    end
    over_mps = 0;
    drain();
    check_idle();
    check_discards();
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      if (sb.rejected[port] != expect_rejected[port]) begin
        sb.fail($sformatf(
                "output %0d: %0d tlps dropped above the mps, %0d expected",
                port,
                sb.rejected[port],
                expect_rejected[port]
                ));
      end
      for (int kind = 0; kind < NUM_DISCARD_KINDS; kind++) begin
        if (egress_counted[port][kind] != expect_dropped[port][kind]) begin
          sb.fail($sformatf(
                  "output %0d: %0d discards of kind %0d counted at the egress, %0d expected",
                  port,
                  egress_counted[port][kind],
                  kind,
                  expect_dropped[port][kind]
                  ));
        end
      end
    end
    if (expect_rejected.sum() == 0) sb.fail("no tlp above the mps was generated");
    no_errors();
  endtask

  task automatic test_discard();
    uerr_percent = 10;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) ready_percent[port] = urand(60, 100);
    reset_dut();
    traffic(2000, '1, '1);
    drain();
    check_idle();
    check_discards();
    if (sb.lost.sum() == 0) sb.fail("no tlp was discarded");
    no_errors();
  endtask

  // killed host requests, alone and packed with live ones, give back their credits and cells
  task automatic test_kill();
    kill_percent = 40;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) ready_percent[port] = urand(50, 100);
    reset_dut();
    traffic(2500, '1, 9'h0ff);
    for (int round = 0; round < 400; round++) begin
      while (queued_cells() > 300) wait_cycles(4);
      void'(random_tlp(HOST_PORT, urand(0, NUM_ROOT_PORTS - 1)));
    end
    drain();
    check_idle();
    check_discards();
    if (sb.counted[HOST_PORT][DISCARD_NONPOSTED] == 0) sb.fail("no host request was killed");
    no_errors();
  endtask

  task automatic test_pool_dbe();
    tlp_c t;
    tlp_c short_tlp;
    int head;
    int uncorr[NUM_PORTS];
    int none[NUM_PORTS];
    for (int port = 0; port < NUM_PORTS; port++) begin
      uncorr[port] = 0;
      none[port]   = 0;
    end
    mps_cfg[1] = MPS_512;
    init_data[1][CLS_P] = 1024;
    reset_dut();
    wait_cycles(20);

    // a double-bit error behind the start of a tlp ends it nullified
    ready_percent[1] = 0;
    t = generate_tlp(0, 1, KIND_MWR, 128, 0, 0, 0);
    short_tlp = generate_tlp(3, 1, KIND_MWR, 16, 0, 0, 64);
    wait_until_sent();
    head = int'(g_out[1].u_reasm.u_list.queue_head[0]);
    upset(1, 1, head, 2);
    mark(t, 0, 1, DISCARD_UNCORR);
    uncorr[1]++;
    ready_percent[1] = 100;
    drain();
    if (sb.nullified[1] != 1) sb.fail("the started tlp was not nullified");

    // a double-bit error in the header word drops the tlp earlier it starts
    ready_percent[2] = 0;
    void'(generate_tlp(4, 2, KIND_MWR, 128, 1, 0, 256));
    wait_until_sent();
    t = generate_tlp(5, 2, KIND_MWR, 8, 0, 0, 8);
    wait_until_sent();
    upset(2, 0, int'(g_out[2].u_reasm.u_list.queue_tail_q[0]), 2);
    mark(t, 0, 2, DISCARD_UNCORR);
    uncorr[2]++;
    ready_percent[2] = 100;
    drain();
    if (discard_seen[2] != 1 || sb.delivered[2] != 1) begin
      sb.fail("the tlp with a bad header was not dropped");
    end

    // the same at the host port, held back by a stalled class
    host_stall[CLS_P] = 1'b1;
    t = generate_tlp(6, HOST_PORT, KIND_MWR, 40, 0, 0, 0);
    wait_until_sent();
    upset(HOST_PORT, 0, int'(g_out[8].u_reasm.u_list.queue_head[CLS_P]), 2);
    mark(t, 0, HOST_PORT, DISCARD_UNCORR);
    uncorr[HOST_PORT]++;
    host_stall = '0;
    drain();
    if (discard_seen[HOST_PORT] != 1) sb.fail("the host tlp with a bad header was not dropped");

    // the lost credits come back when the ports are contained and retrained
    for (int port = 1; port <= 2; port++) begin
      contain.blocked[port] = 1'b1;
      contain_port(port);
      link_up[port] = 1'b0;
      wait_cycles(10);
      link_up[port] = 1'b1;
      contain.blocked[port] = 1'b0;
    end
    traffic(300, '1, '1);
    drain();
    check_idle();
    check_discards();
    check_errors(uncorr, none);
  endtask

  // reservation arithmetic seen from outside: a lone reservation lowers the credits
  // by exactly its need in the next cycle
  bit watch_ledger;
  int ledger_checks;

  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_watch
    int         calm;
    bit         armed;
    wk_class_e  watch_cls;
    wk_credit_t watch_left;

    // sampled at the clock edge, earlier the design's registers change
    always @(posedge clk) begin
      if (armed && avail_seen[port][watch_cls] != watch_left) begin
        sb.fail($sformatf(
                "port %0d class %0d: credits %0d/%0d after a reservation, %0d/%0d expected",
                port,
                watch_cls,
                avail_seen[port][watch_cls].hdr,
                avail_seen[port][watch_cls].data,
                watch_left.hdr,
                watch_left.data
                ));
      end
      if (armed) ledger_checks++;
      armed = 0;
      if (watch_ledger && rst_n && calm >= 8 && fc[port].init_done && rsv_valid[port] &&
          (!rsv_need[port].cont || (rsv_need_second[port].valid && !rsv_need_second[port].cont))) begin
        watch_cls  = rsv_need[port].cls;
        watch_left = avail_seen[port][watch_cls];
        if (!rsv_need[port].cont) begin
          if (!watch_left.hdr_inf) watch_left.hdr -= rsv_need[port].hdr;
          if (!watch_left.data_inf) watch_left.data -= rsv_need[port].data;
        end
        if (rsv_need_second[port].valid && !rsv_need_second[port].cont) begin
          if (!watch_left.hdr_inf) watch_left.hdr -= rsv_need_second[port].hdr;
          if (!watch_left.data_inf) watch_left.data -= rsv_need_second[port].data;
        end
        armed = 1;
      end
      if (!rst_n || fc[port].lim_valid != '0 || rl[port].unit_valid || rl[port].purge_valid ||
          rl[port].purge_busy || rl[port].clear) begin
        calm = 0;
      end else begin
        calm++;
      end
    end
  end

  task automatic test_ledger();
    int none[NUM_PORTS];
    int fc_errors[NUM_PORTS];
    for (int port = 0; port < NUM_PORTS; port++) begin
      none[port] = 0;
      fc_errors[port] = 0;
    end
    mps_cfg[0] = MPS_512;
    init_hdr[0][CLS_P] = 8;
    init_data[0][CLS_P] = 64;
    init_hdr[0][CLS_NP] = 4;
    init_data[0][CLS_NP] = 4;
    hdr_inf[0][CLS_CPL] = 1'b1;
    data_inf[0][CLS_CPL] = 1'b1;
    init_hdr[1][CLS_P] = 16;
    data_inf[1][CLS_P] = 1'b1;
    init_hdr[1][CLS_CPL] = 8;
    init_data[1][CLS_CPL] = 128;
    reset_dut();
    watch_ledger = 1;

    // enough traffic to wrap the 8-bit and 12-bit counters more than once
    for (int round = 0; round < 4; round++) begin
      traffic(400, '1, 9'b0_0000_0011);
      drain();
      check_idle();
    end

    // large writes take the data counter round again
    for (int k = 0; k < 120; k++) begin
      void'(generate_tlp(urand(0, NUM_PORTS - 1), 0, KIND_MWR, 128, 1'(urand(0, 1)), 0, 0));
      while (queued_cells() > 300) wait_cycles(4);
    end
    drain();
    check_idle();

    // with returns held the partner runs dry and nothing overruns it
    returns_on[0] = 1'b0;
    traffic(60, '1, 9'b0_0000_0001);
    wait_cycles(3000);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (reserved_hdr[0][cls] == 0 && !hdr_inf[0][cls] &&
          int'(avail_seen[0][cls].hdr) != headroom_hdr[0][cls]) begin
        sb.fail($sformatf(
                "class %0d: %0d header credits while the partner shows %0d",
                cls,
                avail_seen[0][cls].hdr,
                headroom_hdr[0][cls]
                ));
      end
      if (reserved_data[0][cls] == 0 && !data_inf[0][cls] &&
          int'(avail_seen[0][cls].data) != headroom_data[0][cls]) begin
        sb.fail($sformatf(
                "class %0d: %0d data credits while the partner shows %0d",
                cls,
                avail_seen[0][cls].data,
                headroom_data[0][cls]
                ));
      end
    end
    returns_on[0] = 1'b1;
    drain();
    check_idle();
    watch_ledger = 0;
    if (ledger_checks == 0) sb.fail("no lone reservation was checked");
    if (link_received[0] < 2 * 256 || link_data_total[0] < 2 * 4096) begin
      sb.fail($sformatf(
              "port 0 counters did not wrap twice (%0d tlps, %0d data credits)",
              link_received[0],
              link_data_total[0]
              ));
    end

    // claims rotate among the inputs that raise them and end when the claimant reserves
    claim_req[0][CLS_P] = 9'b0_0010_0100;
    wait_cycles(3);
    if (!credit[0].claim_valid[CLS_P] ||
        !(credit[0].claim_src[CLS_P] inside {PORT_W'(2), PORT_W'(5)})) begin
      sb.fail("no claim granted to a requesting input");
    end
    claim_req[0][CLS_P][credit[0].claim_src[CLS_P]] = 1'b0;
    wait_cycles(3);
    if (!credit[0].claim_valid[CLS_P] || credit[0].claim_src[CLS_P] !=
        PORT_W'(claim_req[0][CLS_P][2] ? 2 : 5)) begin
      sb.fail("the claim did not pass to the other input");
    end
    claim_req[0][CLS_P] = '0;
    wait_cycles(3);
    if (credit[0].claim_valid[CLS_P]) sb.fail("claim held without a request");
    claim_req[0][CLS_P] = 9'b0_0000_1000;
    wait_cycles(3);
    fork
      begin
        bit released;
        released = 0;
        void'(generate_tlp(3, 0, KIND_MWR, 4, 0, 0, 0));
        repeat (200) begin
          @(negedge clk);
          if (!credit[0].claim_valid[CLS_P]) released = 1;
        end
        if (!released) sb.fail("the claim was not released by the claimant's reservation");
      end
    join
    claim_req = '0;
    drain();

    // an update past half the counter range is a protocol error and changes nothing
    wait_cycles(100);
    begin
      wk_credit_t earlier;
      earlier = avail_seen[0][CLS_NP];
      bogus_update[0] = 1'b1;
      wait_cycles(1);
      bogus_update[0] = 1'b0;
      wait_cycles(20);
      fc_errors[0] = 1;
      if (avail_seen[0][CLS_NP] != earlier) sb.fail("a bad update changed the credits");
    end
    check_idle();
    check_errors(none, fc_errors);
  endtask

  // every tlp toward a port that is being flushed is counted once, so the egress counts are
  // added to the reassembly counts of the same port
  task automatic merge_egress_counts(input int port);
    for (int kind = 0; kind < NUM_DISCARD_KINDS; kind++) begin
      discard_counted[port][kind] += egress_counted[port][kind];
      egress_counted[port][kind] = 0;
    end
  endtask

  task automatic mark_toward(input int port);
    for (int src = 0; src < NUM_PORTS; src++) begin
      foreach (sb.expected[src][port][k]) begin
        if (!sb.expected[src][port][k].discard) begin
          mark(sb.expected[src][port][k], 0, port, wk_discard_e'(sb.expected[src][port][k].cls));
        end
      end
    end
  endtask

  task automatic test_contain();
    int port;
    port = 3;
    for (int dst = 0; dst < NUM_ROOT_PORTS; dst++) ready_percent[dst] = urand(50, 100);
    reset_dut();
    fork
      traffic(800, '1, '1);
      wait_cycles(1500);
    join_any
    disable fork;

    // step 1 blocks the port, step 2 flushes the stores, step 3 is under test
    contain.blocked[port] = 1'b1;
    in_block[port] = 1;
    out_block[port] = 1;
    wait_cycles(8);
    flush_stores(port);
    for (int src = 0; src < NUM_PORTS; src++) begin
      foreach (sb.expected[src][port][k]) begin
        if (!sb.expected[src][port][k].discard) begin
          mark(sb.expected[src][port][k], 0, port, wk_discard_e'(sb.expected[src][port][k].cls));
        end
      end
    end
    contain_port(port);

    // the link retrains and the port comes back
    link_up[port] = 1'b0;
    wait_cycles(20);
    link_up[port] = 1'b1;
    contain.blocked[port] = 1'b0;
    in_block[port] = 0;
    out_block[port] = 0;
    traffic(600, '1, '1);
    drain();
    check_idle();
    merge_egress_counts(port);
    check_discards();
    no_errors();
  endtask

  // each root port contained in turn while the other inputs keep every output busy, so that the
  // drop of a partial unit can meet the completion of another unit at the same output
  task automatic test_contain_traffic();
    for (int dst = 0; dst < NUM_ROOT_PORTS; dst++) ready_percent[dst] = urand(50, 100);
    reset_dut();
    for (int round = 0; round < 2 * NUM_ROOT_PORTS; round++) begin
      int port;
      logic [NUM_PORTS-1:0] others;
      port = round % NUM_ROOT_PORTS;
      others = '1;
      others[port] = 1'b0;
      fork
        traffic(400, '1, '1);
        wait_cycles(urand(600, 1200));
      join_any
      disable fork;

      contain.blocked[port] = 1'b1;
      in_block[port] = 1;
      out_block[port] = 1;
      wait_cycles(8);
      flush_stores(port);
      for (int src = 0; src < NUM_PORTS; src++) begin
        foreach (sb.expected[src][port][k]) begin
          if (!sb.expected[src][port][k].discard) begin
            mark(sb.expected[src][port][k], 0, port, wk_discard_e'(sb.expected[src][port][k].cls));
          end
        end
      end
      fork
        traffic(100, others, others);
        contain_port(port);
      join

      link_up[port] = 1'b0;
      wait_cycles(20);
      link_up[port] = 1'b1;
      contain.blocked[port] = 1'b0;
      in_block[port] = 0;
      out_block[port] = 0;
    end
    traffic(400, '1, '1);
    drain();
    check_idle();
    for (int port = 0; port < NUM_ROOT_PORTS; port++) merge_egress_counts(port);
    check_discards();
    no_errors();
  endtask

  task automatic check_pairs();
    $display("two-cell grants %0d", pairs_granted);
    if (pairs_granted == 0) sb.fail("no two-cell grant was made");
  endtask

  // grants that move two cells wherever the next cell of the voq qualifies
  task automatic test_two_cell();
    pair_percent = 80;
    test_random();
    check_pairs();
  endtask

  task automatic test_two_cell_contain();
    pair_percent = 80;
    test_contain_traffic();
    check_pairs();
  endtask

  task automatic test_two_cell_ledger();
    pair_percent = 80;
    test_ledger();
    check_pairs();
  endtask

  task automatic wait_host(input int cls, input int count);
    int waited;
    waited = 0;
    while (host_received[cls] < count) begin
      wait_cycles(1);
      waited++;
      if (waited > 3000) begin
        sb.fail($sformatf(
                "host: class %0d stuck at %0d tlps, %0d expected", cls, host_received[cls], count));
        return;
      end
    end
  endtask

  task automatic test_host_order();
    int base[NUM_CLASSES];
    reset_dut();
    wait_cycles(20);

    // posted writes and a completion pass a read whose channel is stalled
    host_stall[CLS_NP] = 1'b1;
    wait_cycles(30);
    base = host_received;
    void'(generate_tlp(2, HOST_PORT, KIND_MRD, 0, 0, 0, 0));
    for (int k = 0; k < 5; k++) void'(generate_tlp(2, HOST_PORT, KIND_MWR, urand(1, 64), 0, 0, 0));
    void'(generate_tlp(2, HOST_PORT, KIND_CPLD, 16, 0, 0, 0));
    wait_host(int'(CLS_P), base[CLS_P] + 5);
    wait_host(int'(CLS_CPL), base[CLS_CPL] + 1);
    wait_cycles(200);
    if (host_received[CLS_NP] != base[CLS_NP]) sb.fail("host: read went through a stall");
    host_stall[CLS_NP] = 1'b0;
    wait_host(int'(CLS_NP), base[CLS_NP] + 1);

    // a read and a completion wait for an earlier posted write of their input
    host_stall[CLS_P] = 1'b1;
    wait_cycles(30);
    base = host_received;
    void'(generate_tlp(4, HOST_PORT, KIND_MWR, 32, 0, 0, 0));
    void'(generate_tlp(4, HOST_PORT, KIND_MRD, 0, 1, 0, 0));
    void'(generate_tlp(4, HOST_PORT, KIND_CPLD, 4, 0, 0, 0));
    wait_until_sent();
    wait_cycles(300);
    if (host_received[CLS_NP] != base[CLS_NP] || host_received[CLS_CPL] != base[CLS_CPL]) begin
      sb.fail("host: a read or completion passed an earlier posted write");
    end
    host_stall[CLS_P] = 1'b0;
    wait_host(int'(CLS_P), base[CLS_P] + 1);
    wait_host(int'(CLS_NP), base[CLS_NP] + 1);
    wait_host(int'(CLS_CPL), base[CLS_CPL] + 1);

    // then everything toward the host with stalls that come and go
    fork
      traffic(1500, '1, 9'b1_0000_0000);
      begin
        repeat (40) begin
          wait_cycles(urand(20, 200));
          host_stall = NUM_CLASSES'(urand(0, 7));
        end
        host_stall = '0;
      end
    join
    host_stall = '0;
    drain();
    check_idle();
    no_errors();
  endtask

  // every output 8 quota filled with partial tlps from all nine inputs while the host
  // takes nothing, then each class drains while the others stay stalled and full
  localparam int HOST_RELEASE_ORDER[NUM_CLASSES] = '{CLS_P, CLS_CPL, CLS_NP};

  task automatic test_host_quota();
    int base [NUM_CLASSES];
    int sent [NUM_CLASSES];
    int full [NUM_CLASSES];
    int used;
    reset_dut();
    wait_cycles(20);
    host_stall = '1;
    wait_cycles(30);
    base = host_received;
    sent = '{0, 0, 0};

    // reads in rounds, each granted before the next so that none share a cell,
    // until the non-posted quota is used up
    for (int round = 0; round < 4 && sent[CLS_NP] < HOST_QUOTA_CELLS[CLS_NP]; round++) begin
      for (int src = 0; src < NUM_PORTS && sent[CLS_NP] < HOST_QUOTA_CELLS[CLS_NP]; src++) begin
        if (generate_tlp(src, HOST_PORT, KIND_MRD, 1, 1, 0, 0) != null) sent[CLS_NP]++;
      end
      wait_until_sent();
    end

    // a 5-cell write and completion from every input, granted cell by cell across the
    // inputs, and then a read that cannot start
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (generate_tlp(src, HOST_PORT, KIND_MWR, 64, 0, 0, 0) != null) sent[CLS_P]++;
      if (generate_tlp(src, HOST_PORT, KIND_CPLD, 64, 0, 0, 0) != null) sent[CLS_CPL]++;
      if (generate_tlp(src, HOST_PORT, KIND_MRD, 1, 1, 0, 0) != null) sent[CLS_NP]++;
    end
    wait_cycles(3000);

    // every tlp that started has all its cells in the pool
    if (!crossed()) sb.fail("host quota: grants still crossing with the host stalled");
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (voq[src][HOST_PORT].size() > 0 && !voq[src][HOST_PORT][0].first) begin
        sb.fail($sformatf("host quota: input %0d left a tlp half across", src));
      end
    end

    // A 5-cell tlp needs 7 cells left and a read one, so each quota is full. The pool
    // holds no more than the quotas took.
    full = '{6, 0, 6};
    used = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (quota_hdr[cls] < 0 || quota_hdr[cls] > full[cls]) begin
        sb.fail($sformatf(
                "host quota: class %0d has %0d of %0d cells left with its tlps waiting",
                cls,
                quota_hdr[cls],
                HOST_QUOTA_CELLS[cls]
                ));
      end
      used += HOST_QUOTA_CELLS[cls] - quota_hdr[cls];
      if (host_received[cls] != base[cls]) sb.fail("host quota: a stalled class was taken");
    end
    if (POOL_CELLS - int'(pool_left[HOST_PORT]) > used) begin
      sb.fail($sformatf(
              "host quota: %0d pool cells in use, %0d reserved by the quotas",
              POOL_CELLS - int'(pool_left[HOST_PORT]),
              used
              ));
    end

    // Each class drains while the classes after it stay stalled and full. The inputs
    // of this testbench keep one queue per output, so the classes are released in
    // the order their tlps were queued.
    foreach (HOST_RELEASE_ORDER[k]) begin
      int cls;
      int waited;
      cls = HOST_RELEASE_ORDER[k];
      host_stall[cls] = 1'b0;
      waited = 0;
      while (host_received[cls] < base[cls] + sent[cls] && waited < 20000) begin
        wait_cycles(1);
        waited++;
      end
      if (host_received[cls] != base[cls] + sent[cls]) begin
        sb.fail($sformatf(
                "host quota: class %0d delivered %0d of %0d with the later classes stalled",
                cls,
                host_received[cls] - base[cls],
                sent[cls]
                ));
      end
    end
    host_stall = '0;
    drain();
    check_idle();
    no_errors();
  endtask

  task automatic test_scrub();
    int acks [2*NUM_PORTS];
    bit seen [2*NUM_PORTS] [POOL_CELLS];
    int sbes;
    reset_dut();
    scrub_req = '1;
    sbes = 0;
    for (int bank = 0; bank < 2 * NUM_PORTS; bank++) begin
      acks[bank] = 0;
      for (int word = 0; word < POOL_CELLS; word++) seen[bank][word] = 0;
    end
    fork
      traffic(1500, '1, '1);
      begin
        // single-bit upsets land in words in use and free alike, one per word
        int words[$];
        for (int word = 0; word < POOL_CELLS; word++) words.push_back(word);
        words.shuffle();
        for (int k = 0; k < 40; k++) begin
          wait_cycles(urand(20, 80));
          g_out[1].u_reasm.u_bank0.u_ram.u_upset.flip(words[k], urand(0, 287));
          g_out[2].u_reasm.u_bank1.u_ram.u_upset.flip(words[k+40], urand(0, 287));
        end
      end
      begin
        repeat (30000) begin
          @(negedge clk);
          for (int bank = 0; bank < 2 * NUM_PORTS; bank++) begin
            if (scrub_acks[bank]) begin
              acks[bank]++;
              seen[bank][scrub_addrs[bank][POOL_CELL_W-1:0]] = 1;
            end
            if (scrub_sbes[bank]) sbes++;
          end
        end
      end
    join
    drain();
    for (int bank = 0; bank < 2 * NUM_PORTS; bank++) begin
      int covered;
      covered = 0;
      for (int word = 0; word < POOL_CELLS; word++) covered += seen[bank][word];
      if (covered != POOL_CELLS) begin
        sb.fail($sformatf("bank %0d: scrub reached %0d of %0d words", bank, covered, POOL_CELLS));
      end
    end
    if (sbes == 0) sb.fail("no corrected error was reported");
    scrub_req = '0;
    wait_cycles(20);
    check_idle();
    no_errors();
  endtask

  // Streams of one-beat reads and writes from three inputs each to outputs 3 and 7, one tlp to a
  // cell at output 3 and one or two at output 7. Each output must drain two short cells a timecell, less
  // the scrub cycles that bank 0 of output 3 gives back to its scrub requests.
  task automatic feed_short(input int dst, input int first_src, input int count, input bit single);
    for (int k = 0; k < count; k++) begin
      for (int src = first_src; src < first_src + 3; src++) begin
        tlp_c t;
        while (voq[src][dst].size() > 24) wait_cycles(1);
        t = generate_tlp(src, dst, (src % 2 == 0) ? KIND_MRD : KIND_MWR, 1, 0, 0, urand(0, 1000));
        if (single || urand(0, 1) == 1) voq[src][dst][$].packable = 0;
      end
    end
  endtask

  task automatic test_short_cells();
    localparam int WINDOW = 2000;
    localparam int SCRUB_BANK = 6;
    int start_count[NUM_ROOT_PORTS];
    int scrub_waits;
    int scrub_longest;
    bit feeding;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      hdr_inf[port]  = '1;
      data_inf[port] = '1;
    end
    pair_percent = 100;
    scrub_waits = 0;
    scrub_longest = 0;
    feeding = 1;
    reset_dut();
    fork
      begin
        fork
          feed_short(3, 0, 700, 1);
          feed_short(7, 4, 700, 0);
        join
        feeding = 0;
      end
      begin
        wait_cycles(800);
        foreach (start_count[port]) start_count[port] = link_received[port];
        wait_cycles(WINDOW);
        foreach (start_count[port]) start_count[port] = link_received[port] - start_count[port];
        if (!feeding) sb.fail("the stream ended before the measurement window");
      end
      while (feeding) begin
        int waited;
        wait_cycles(urand(200, 300));
        scrub_req[SCRUB_BANK] = 1'b1;
        waited = 0;
        while (!scrub_acks[SCRUB_BANK]) begin
          wait_cycles(1);
          waited++;
        end
        scrub_req[SCRUB_BANK] = 1'b0;
        scrub_waits++;
        if (waited > scrub_longest) scrub_longest = waited;
      end
    join
    drain();
    $display(
        "short cells: %0d tlps at output 3 and %0d at output 7 in %0d cycles, %0d scrub words, longest wait %0d cycles",
        start_count[3], start_count[7], WINDOW, scrub_waits, scrub_longest);
    // two cells a timecell, at least one tlp each, with a few cycles of margin
    foreach (start_count[port]) begin
      if ((port == 3 || port == 7) && start_count[port] < (2 * WINDOW / CELL_BEATS) * 95 / 100) begin
        sb.fail($sformatf(
                "output %0d drained %0d tlps in %0d cycles", port, start_count[port], WINDOW));
      end
    end
    if (scrub_waits < 5 || scrub_longest > 3 * CELL_BEATS) begin
      sb.fail(
          $sformatf(
          "bank 0 of output 3: %0d scrub words, longest wait %0d cycles", scrub_waits, scrub_longest
          ));
    end
    check_idle();
    check_discards();
    no_errors();
  endtask

  // The link of port 5 goes down in mid-traffic, four times. The data link layer takes nothing
  // from then on, units keep completing at output 5 until the flush reaches it, every tlp toward
  // the port that never reached the partner is counted once, by the egress or by the
  // reassembly, and the ledger starts again from the partner's InitFC when the link returns.
  task automatic test_link_down();
    localparam int PORT = 5;
    int ready_before;
    for (int dst = 0; dst < NUM_ROOT_PORTS; dst++) ready_percent[dst] = urand(50, 100);
    pair_percent = 50;
    reset_dut();
    for (int round = 0; round < 4; round++) begin
      fork
        traffic(500, '1, '1);
        wait_cycles(urand(600, 1200));
      join_any
      disable fork;

      // changed after the rising edge, so the partner model sees them together
      @(posedge clk);
      ready_before = ready_percent[PORT];
      link_up[PORT] = 1'b0;
      ready_percent[PORT] = 0;
      contain.blocked[PORT] = 1'b1;
      in_block[PORT] = 1;
      out_block[PORT] = 1;
      wait_cycles(urand(8, 80));
      flush_stores(PORT);
      mark_toward(PORT);
      contain_port(PORT);

      wait_cycles(urand(0, 40));
      @(posedge clk);
      link_up[PORT] = 1'b1;
      ready_percent[PORT] = ready_before;
      while (!fc[PORT].init_done) wait_cycles(1);
      contain.blocked[PORT] = 1'b0;
      in_block[PORT] = 0;
      out_block[PORT] = 0;
    end
    traffic(500, '1, '1);
    drain();
    check_idle();
    merge_egress_counts(PORT);
    check_discards();
    no_errors();
  endtask

  // A port whose link takes nothing, its pool filled with one-beat tlps packed up to four
  // to a cell, then blocked with its inputs' stores flushed toward it.
  task automatic stall_and_block(int port);
    ready_percent[port] = 0;
    hdr_inf[port] = '1;
    data_inf[port] = '1;
    reset_dut();
    for (int k = 0; k < 2000 && pool_left[port] > 4; k++) begin
      for (int src = 0; src < NUM_PORTS; src++) begin
        if (src == port || voq[src][port].size() > 8) continue;
        void'(generate_tlp(src, port, (k % 3 == 0) ? KIND_MRD : KIND_MWR, 1, 0, 0, urand(0, 1000)));
      end
      wait_cycles(2);
    end
    wait_cycles(400);

    contain.blocked[port] = 1'b1;
    in_block[port] = 1;
    out_block[port] = 1;
    wait_cycles(8);
    flush_stores(port);
  endtask

  // the contained port's link retrains and the port is released, then traffic runs on every
  // output and every count is checked
  task automatic release_and_check(int port);
    link_up[port] = 1'b0;
    wait_cycles(20);
    ready_percent[port] = 100;
    link_up[port] = 1'b1;
    while (!fc_init_done[port]) wait_cycles(1);
    contain.blocked[port] = 1'b0;
    in_block[port] = 0;
    out_block[port] = 0;
    traffic(300, '1, '1);
    drain();
    check_idle();
    merge_egress_counts(port);
    check_discards();
    no_errors();
  endtask

  // Output 2's link takes nothing while one-beat tlps, packed up to four to a cell, fill its
  // pool. The port is then contained, and the reassembly step must end within its bound, which
  // grows with the number of tlps it drops, since each is reported on its own.
  task automatic test_contain_stalled();
    localparam int PORT = 2;
    int start;
    int took;
    int dropped;
    int used;
    stall_and_block(PORT);
    used = POOL_CELLS - int'(pool_left[PORT]);
    dropped = 0;
    for (int src = 0; src < NUM_PORTS; src++) dropped += sb.expected[src][PORT].size();
    mark_toward(PORT);
    start = cycle;
    contain_port(PORT);
    took = cycle - start - 5;
    $display(
        "contain_stalled: pool %0d of %0d cells used, %0d tlps dropped, step 3 took %0d cycles",
        POOL_CELLS - int'(pool_left[PORT]), POOL_CELLS, dropped, took);
    if (took > 40 + dropped) begin
      sb.fail($sformatf("step 3 took %0d cycles for %0d tlps", took, dropped));
    end

    release_and_check(PORT);
  endtask

  // A double-bit error in the bank 0 word of a second short cell, which is read in the scrub
  // cycle, drops that cell's tlp before it starts and leaves the tlps around it. A long write
  // ahead of them fills the output fifo while the link is stalled, so that the three one-beat
  // writes wait in the pool and the second and third are found behind the head.
  task automatic test_pool_dbe_second();
    tlp_c tlps[3];
    int uncorr[NUM_PORTS];
    int none[NUM_PORTS];
    int second;
    int walk;
    int pairs;
    for (int port = 0; port < NUM_PORTS; port++) begin
      uncorr[port] = 0;
      none[port]   = 0;
    end
    hdr_inf[1]  = '1;
    data_inf[1] = '1;
    reset_dut();
    wait_cycles(20);

    ready_percent[1] = 0;
    void'(generate_tlp(0, 1, KIND_MWR, 64, 0, 0, 0));
    for (int k = 0; k < 3; k++) begin
      tlps[k] = generate_tlp(0, 1, KIND_MWR, 1, 0, 0, 512 + 16 * k);
      voq[0][1][$].packable = 0;
    end
    wait_until_sent();

    // the walk in front of the tail holds the second one-beat write
    walk = int'(g_out[1].u_reasm.u_list.queue_head[0]);
    while (int'(g_out[1].u_reasm.u_list.link_q[walk]) !=
           int'(g_out[1].u_reasm.u_list.queue_tail_q[0]))
      walk = int'(g_out[1].u_reasm.u_list.link_q[walk]);
    second = walk;
    upset(1, 0, second, 2);
    mark(tlps[1], 0, 1, DISCARD_UNCORR);
    uncorr[1]++;
    pairs = 0;
    ready_percent[1] = 100;
    fork
      drain();
      repeat (400) begin
        @(negedge clk);
        if (g_out[1].u_reasm.take_two) pairs++;
      end
    join
    if (pairs == 0) sb.fail("no walk behind the head was read in the scrub cycle");
    if (discard_seen[1] != 1 || sb.delivered[1] != 3) begin
      sb.fail(
          $sformatf(
          "%0d discards and %0d tlps delivered, 1 and 3 expected", discard_seen[1], sb.delivered[1]
          ));
    end
    check_idle();
    check_discards();
    check_errors(uncorr, none);
  endtask

  // pool state of outputs 1 and 2, used only to find where a tlp of the bench sits
  function automatic int queue_head_of(input int port);
    case (port)
      1: return int'(g_out[1].u_reasm.u_list.queue_head[0]);
      2: return int'(g_out[2].u_reasm.u_list.queue_head[0]);
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return 0;
  endfunction

  function automatic int queue_tail_of(input int port);
    case (port)
      1: return int'(g_out[1].u_reasm.u_list.queue_tail_q[0]);
      2: return int'(g_out[2].u_reasm.u_list.queue_tail_q[0]);
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return 0;
  endfunction

  function automatic int link_of(input int port, input int slot);
    case (port)
      1: return int'(g_out[1].u_reasm.u_list.link_q[slot]);
      2: return int'(g_out[2].u_reasm.u_list.link_q[slot]);
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return 0;
  endfunction

  function automatic int free_tail_of(input int port);
    case (port)
      1: return int'(g_out[1].u_reasm.u_list.free_tail_q);
      2: return int'(g_out[2].u_reasm.u_list.free_tail_q);
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return 0;
  endfunction

  function automatic int free_head_of(input int port);
    case (port)
      1: return int'(g_out[1].u_reasm.u_list.free_head);
      2: return int'(g_out[2].u_reasm.u_list.free_head);
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return 0;
  endfunction

  function automatic bit alloc_of(input int port);
    case (port)
      1: return g_out[1].u_reasm.u_arrive.alloc;
      2: return g_out[2].u_reasm.u_arrive.alloc;
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return 0;
  endfunction

  // first cell of the partial unit from src, or -1 when there is none
  function automatic int context_first_of(input int port, input int src);
    case (port)
      1:
      if (g_out[1].u_reasm.u_arrive.busy_q[src])
        return int'(g_out[1].u_reasm.u_arrive.first_q[src]);
      2:
      if (g_out[2].u_reasm.u_arrive.busy_q[src])
        return int'(g_out[2].u_reasm.u_arrive.first_q[src]);
      default: $fatal(1, "no pool probe for output %0d", port);
    endcase
    return -1;
  endfunction

  // the cells of the release queue from its head, in release order
  function automatic void queue_cells(input int port, ref int cells[$]);
    int slot;
    cells.delete();
    slot = queue_head_of(port);
    cells.push_back(slot);
    while (slot != queue_tail_of(
        port
    ) && cells.size() <= POOL_CELLS) begin
      slot = link_of(port, slot);
      cells.push_back(slot);
    end
  endfunction

  // the bank's scrubber runs until it has reported the word, which must hold a double-bit error
  task automatic scrub_word(input int port, input int bank, input int word);
    int index;
    int waited;
    bit found;
    index = 2 * port + bank;
    found = 0;
    waited = 0;
    scrub_req[index] = 1'b1;
    while (!found && waited < 8 * POOL_CELLS * CELL_BEATS) begin
      @(negedge clk);
      waited++;
      if (scrub_acks[index] && int'(scrub_addrs[index][POOL_CELL_W-1:0]) == word) begin
        found = 1;
        if (!scrub_dbes[index]) begin
          sb.fail($sformatf(
                  "output %0d bank %0d: no double-bit error found in word %0d", port, bank, word));
        end
      end
    end
    scrub_req[index] = 1'b0;
    if (!found)
      sb.fail($sformatf("output %0d bank %0d: word %0d never scrubbed", port, bank, word));
  endtask

  // steps 1 and 2 of a containment of the port, as the scrubber's error starts it, with every
  // tlp toward the port allowed to be dropped and counted by class
  task automatic block_port(input int port);
    contain.blocked[port] = 1'b1;
    in_block[port] = 1;
    out_block[port] = 1;
    wait_cycles(8);
    flush_stores(port);
    mark_toward(port);
  endtask

  // A double-bit error that the scrubber finds in the bank 1 word of a write waiting in a
  // stalled output's pool. The port is then contained. The write with the bad word is counted
  // as an uncorrectable discard, and the writes waiting with it by class.
  task automatic test_pool_dbe_scrub();
    localparam int PORT = 1;
    tlp_c tlps [6];
    int   cells[$];
    mps_cfg[PORT]  = MPS_512;
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    ready_percent[PORT] = 0;
    for (int k = 0; k < 6; k++) tlps[k] = generate_tlp(0, PORT, KIND_MWR, 64, 0, 0, 256 * k);
    wait_until_sent();

    // the cell in front of the tail holds beats 12 to 15 of the last write
    queue_cells(PORT, cells);
    upset(PORT, 1, cells[cells.size()-2], 2);
    scrub_word(PORT, 1, cells[cells.size()-2]);

    block_port(PORT);
    mark(tlps[5], 0, PORT, DISCARD_UNCORR);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // Two packed cells, each of two writes of two beats, wait behind two long writes. The
  // scrubber finds a double-bit error in bank 0 of the first cell and in bank 1 of the second,
  // so the first write of the first cell and the second write of the second are uncorrectable
  // discards, and their partners in the cells are counted by class.
  task automatic test_pool_dbe_scrub_packed();
    localparam int PORT = 1;
    tlp_c packed_tlps[2][2];
    int cells[$];
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    ready_percent[PORT] = 0;
    for (int k = 0; k < 2; k++) void'(generate_tlp(0, PORT, KIND_MWR, 64, 0, 0, 256 * k));
    for (int index = 0; index < 2; index++) begin
      for (int k = 0; k < 2; k++) begin
        packed_tlps[index][k] = generate_tlp(0, PORT, KIND_MWR, 4, 0, 0, 512 + 64 * index + 16 * k);
        if (packed_tlps[index][k].nbeats() != 2)
          $fatal(1, "TEST FAILED: %0s, write not 2 beats", test);
      end
      if (voq[0][PORT][$].tlps.size() != 2) $fatal(1, "TEST FAILED: %0s, writes not packed", test);
      voq[0][PORT][$].packable = 0;
    end
    wait_until_sent();

    queue_cells(PORT, cells);
    if (cells.size() < 3) $fatal(1, "TEST FAILED: %0s, packed cells already read", test);
    upset(PORT, 0, cells[cells.size()-2], 2);
    upset(PORT, 1, cells[cells.size()-1], 2);
    scrub_word(PORT, 0, cells[cells.size()-2]);
    scrub_word(PORT, 1, cells[cells.size()-1]);

    block_port(PORT);
    mark(packed_tlps[0][0], 0, PORT, DISCARD_UNCORR);
    mark(packed_tlps[1][1], 0, PORT, DISCARD_UNCORR);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // The scrubber finds a double-bit error in bank 0 of a free cell that an earlier write used,
  // so that its beat sideband still shows valid beats. The writes waiting in the pool are
  // counted by class and none as uncorrectable.
  task automatic test_pool_dbe_scrub_free();
    localparam int PORT = 2;
    int free_cell;
    int cells[$];
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    for (int k = 0; k < 20; k++) void'(generate_tlp(4 * (k % 2), PORT, KIND_MWR, 8, 0, 0, 16 * k));
    drain();
    free_cell = free_tail_of(PORT);

    ready_percent[PORT] = 0;
    for (int k = 0; k < 4; k++) void'(generate_tlp(0, PORT, KIND_MWR, 64, 0, 0, 256 * k));
    wait_until_sent();
    queue_cells(PORT, cells);
    foreach (cells[k]) begin
      if (cells[k] == free_cell) $fatal(1, "TEST FAILED: %0s, cell %0d is held", test, free_cell);
    end

    upset(PORT, 0, free_cell, 2);
    scrub_word(PORT, 0, free_cell);

    block_port(PORT);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // Two 512-byte writes from inputs 0 and 4 are partial at output 1 when its port is contained.
  // The scrubber has found a double-bit error in bank 1 of the first cell of the write from
  // input 0, which is then an uncorrectable discard, while the write from input 4 is counted by
  // class.
  task automatic test_pool_dbe_scrub_partial();
    localparam int PORT = 1;
    localparam int SOURCES[2] = '{0, 4};
    tlp_c tlps[2];
    int first;
    int waited;
    mps_cfg[PORT]  = MPS_512;
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    // each input stops after five of its nine cells
    ready_percent[PORT] = 0;
    foreach (SOURCES[k]) tlps[k] = generate_tlp(SOURCES[k], PORT, KIND_MWR, 128, 0, 0, 0);
    waited = 0;
    while (!(in_block[SOURCES[0]] && in_block[SOURCES[1]])) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "TEST FAILED: %0s, cells were never granted", test);
      foreach (SOURCES[k]) if (voq[SOURCES[k]][PORT].size() <= 4) in_block[SOURCES[k]] = 1;
    end
    while (!crossed()) wait_cycles(1);
    wait_cycles(40);

    first = context_first_of(PORT, SOURCES[0]);
    if (first < 0 || context_first_of(PORT, SOURCES[1]) < 0) begin
      $fatal(1, "TEST FAILED: %0s, no partial unit at output %0d", test, PORT);
    end
    upset(PORT, 1, first, 2);
    scrub_word(PORT, 1, first);

    block_port(PORT);
    foreach (SOURCES[k]) in_block[SOURCES[k]] = 0;
    mark(tlps[0], 1, PORT, DISCARD_UNCORR);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // The same two partial writes at output 1, where the scrubber has flagged the first cell of
  // the write from input 0, but the port contained is 0. The write from input 0 is dropped and
  // counted as an uncorrectable discard of port 1, whose pool held the error, and the write from
  // input 4 completes once its input is free again.
  task automatic test_pool_dbe_scrub_other();
    localparam int PORT = 1;
    localparam int SOURCES[2] = '{0, 4};
    tlp_c tlps[2];
    int first;
    int waited;
    mps_cfg[PORT]  = MPS_512;
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    ready_percent[PORT] = 0;
    foreach (SOURCES[k]) tlps[k] = generate_tlp(SOURCES[k], PORT, KIND_MWR, 128, 0, 0, 0);
    waited = 0;
    while (!(in_block[SOURCES[0]] && in_block[SOURCES[1]])) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "TEST FAILED: %0s, cells were never granted", test);
      foreach (SOURCES[k]) if (voq[SOURCES[k]][PORT].size() <= 4) in_block[SOURCES[k]] = 1;
    end
    while (!crossed()) wait_cycles(1);
    wait_cycles(40);

    first = context_first_of(PORT, SOURCES[0]);
    if (first < 0 || context_first_of(PORT, SOURCES[1]) < 0) begin
      $fatal(1, "TEST FAILED: %0s, no partial unit at output %0d", test, PORT);
    end
    upset(PORT, 1, first, 2);
    scrub_word(PORT, 1, first);

    block_port(SOURCES[0]);
    in_block[SOURCES[1]] = 0;
    mark(tlps[0], 1, PORT, DISCARD_UNCORR);
    contain_port(SOURCES[0]);

    ready_percent[PORT] = 100;
    release_and_check(SOURCES[0]);
  endtask

  // A scrub read of a word with a double-bit error is overtaken by the write of a new cell into
  // that word, once with the scrub read in phase 0 of the cell's arrival and once in phase 1.
  // The scrubber still reports the old error after the write, and the write must win, so the
  // two writes, held behind two long ones that fill the output fifo, are counted by class and
  // none as uncorrectable.
  task automatic test_pool_dbe_scrub_race();
    localparam int PORT = 1;
    localparam int INDEX = 2 * PORT;
    int word;
    int waited;
    int reported;
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(200);

    ready_percent[PORT] = 0;
    for (int k = 0; k < 2; k++) void'(generate_tlp(4, PORT, KIND_MWR, 64, 0, 0, 256 * k));
    wait_until_sent();

    reported = 0;
    for (int lag = 0; lag < 2; lag++) begin
      // the scrubber is brought to the next free cell
      word = free_head_of(PORT);
      if (word == 0) $fatal(1, "TEST FAILED: %0s, no cell taken by the long writes", test);
      scrub_req[INDEX] = 1'b1;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        if (waited > 8 * POOL_CELLS * CELL_BEATS)
          $fatal(1, "TEST FAILED: %0s, scrubber stuck", test);
      end while (!(scrub_acks[INDEX] && int'(scrub_addrs[INDEX][POOL_CELL_W-1:0]) == word - 1));
      scrub_req[INDEX] = 1'b0;

      upset(PORT, 0, word, 2);
      void'(generate_tlp(0, PORT, KIND_MWR, 13, 0, 0, 512 + 64 * lag));
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        if (waited > 200) $fatal(1, "TEST FAILED: %0s, the write never arrived", test);
      end while (!alloc_of(
          PORT
      ));
      if (free_head_of(PORT) != word)
        $fatal(1, "TEST FAILED: %0s, write not in cell %0d", test, word);
      repeat (lag) @(negedge clk);
      scrub_req[INDEX] = 1'b1;
      @(negedge clk);
      scrub_req[INDEX] = 1'b0;
      for (int k = 0; k < 8; k++) begin
        @(negedge clk);
        if (scrub_acks[INDEX] && int'(scrub_addrs[INDEX][POOL_CELL_W-1:0]) == word &&
            scrub_dbes[INDEX])
          reported++;
      end
    end
    wait_until_sent();
    if (reported != 2) begin
      sb.fail($sformatf("%0d of 2 raced scrub reads reported the old double-bit error", reported));
    end

    block_port(PORT);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // A 256-byte write of five cells waits in the pool behind two long writes, with double-bit
  // errors in bank 1 of its first and third cells, and the scrubber has flagged the third. The
  // link then takes beats until the reader has pushed the first bad beat of the write into the
  // fifo, where the port is blocked. The write is open in the fifo with its tail in the pool, so
  // the walk must leave the flagged tail out and the write is counted once as uncorrectable.
  task automatic test_pool_dbe_scrub_tail();
    localparam int PORT = 2;
    tlp_c split_write;
    int cells[$];
    int waited;
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    ready_percent[PORT] = 0;
    for (int k = 0; k < 2; k++) void'(generate_tlp(0, PORT, KIND_MWR, 64, 0, 0, 256 * k));
    split_write = generate_tlp(0, PORT, KIND_MWR, 64, 0, 0, 512);
    if (split_write.nbeats() != 17) $fatal(1, "TEST FAILED: %0s, write not five cells", test);
    wait_until_sent();

    // the write's five cells are the last five of the queue
    queue_cells(PORT, cells);
    if (cells.size() < 6) $fatal(1, "TEST FAILED: %0s, the write was already read", test);
    upset(PORT, 1, cells[cells.size()-5], 2);
    upset(PORT, 1, cells[cells.size()-3], 2);
    scrub_word(PORT, 1, cells[cells.size()-3]);

    ready_percent[PORT] = 100;
    waited = 0;
    while (!(g_out[PORT].u_reasm.u_read.push && g_out[PORT].u_reasm.u_read.push_bad)) begin
      @(negedge clk);
      waited++;
      if (waited > 400) $fatal(1, "TEST FAILED: %0s, the bad word was never read", test);
    end
    ready_percent[PORT] = 0;

    block_port(PORT);
    mark(split_write, 0, PORT, DISCARD_UNCORR);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // One-cell writes wait behind a full output fifo. A double-bit error is placed in the header
  // word of the first cell left in the pool, and the link then takes beats until the reader has
  // pushed that write's bad beat into the fifo, where the port is blocked. The write never
  // reaches the head of the fifo, raises no error of its own, and is counted as an
  // uncorrectable discard when the pool is dropped.
  task automatic test_pool_dbe_fifo();
    localparam int PORT = 2;
    localparam int WRITES = 8;
    tlp_c tlps[WRITES];
    int cells[$];
    int waited;
    hdr_inf[PORT]  = '1;
    data_inf[PORT] = '1;
    reset_dut();
    wait_cycles(20);

    ready_percent[PORT] = 0;
    for (int k = 0; k < WRITES; k++) begin
      tlps[k] = generate_tlp(0, PORT, KIND_MWR, 13, 0, 0, 16 * k);
      if (tlps[k].nbeats() != CELL_BEATS) $fatal(1, "TEST FAILED: %0s, write not one cell", test);
    end
    wait_until_sent();

    // the writes still in the pool are the last ones queued
    queue_cells(PORT, cells);
    if (cells.size() < 2 || cells.size() > WRITES - 2) begin
      $fatal(1, "TEST FAILED: %0s, %0d writes left in the pool", test, cells.size());
    end
    upset(PORT, 0, cells[0], 2);

    ready_percent[PORT] = 100;
    waited = 0;
    while (!(g_out[PORT].u_reasm.u_read.push && g_out[PORT].u_reasm.u_read.push_bad)) begin
      @(negedge clk);
      waited++;
      if (waited > 200) $fatal(1, "TEST FAILED: %0s, the bad word was never read", test);
    end
    ready_percent[PORT] = 0;

    block_port(PORT);
    mark(tlps[WRITES-cells.size()], 0, PORT, DISCARD_UNCORR);
    contain_port(PORT);

    release_and_check(PORT);
  endtask

  // The same stalled output, with the step forced 20 cycles after it starts, as the sequencer
  // does at its bound. Every output must then be done within 64 cycles, and the discards still
  // waiting are reported after done.
  task automatic test_contain_forced();
    localparam int PORT = 2;
    int waited;
    stall_and_block(PORT);
    mark_toward(PORT);
    contain.reasm_valid = 1'b1;
    contain.reasm_port  = PORT_W'(PORT);
    wait_cycles(20);
    contain.reasm_force = 1'b1;
    waited = 0;
    while (reasm_done_seen != '1 && waited <= 64) begin
      wait_cycles(1);
      waited++;
    end
    $display("contain_forced: every output done %0d cycles after the force", waited);
    if (waited > 64)
      sb.fail($sformatf("outputs %b not done 64 cycles after the force", reasm_done_seen));
    contain.reasm_valid = 1'b0;
    contain.reasm_force = 1'b0;
    wait_cycles(2);
    if (reasm_done_seen != '0) sb.fail("reasm_done held after reasm_valid dropped");
    wait_cycles(600);

    release_and_check(PORT);
  endtask

  task automatic test_reset();
    for (int port = 0; port < NUM_ROOT_PORTS; port++) ready_percent[port] = urand(50, 100);
    reset_dut();
    fork
      traffic(1000, '1, '1);
      wait_cycles(2500);
    join_any
    disable fork;

    // reset in mid-traffic, with a grant toward the host in the first cycle the pool takes one
    hold_reset = 1'b1;
    wait_cycles(1);
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dst = 0; dst < NUM_PORTS; dst++) voq[src][dst].delete();
    end
    sb = new();
    for (int port = 0; port < NUM_ROOT_PORTS; port++) sb.rcb_bytes[port] = rcb_of(port);
    wait_cycles(4);
    void'(generate_tlp(1, HOST_PORT, KIND_MWR, 4, 0, 0, 0));
    reset_grant = 1;
    next_src[HOST_PORT] = 1;
    next_cell[HOST_PORT] = voq[1][HOST_PORT].pop_front();
    next_cell[HOST_PORT].granted = 1;
    hold_reset = 1'b0;
    wait_cycles(1);
    while (!pool_ok_seen[HOST_PORT]) wait_cycles(1);
    wait_cycles(1);
    if (!first_grant) sb.fail("no grant in the first cycle after the pool was initialized");

    traffic(1000, '1, '1);
    drain();
    check_idle();
    check_discards();
    no_errors();
  endtask

  // progress report with +verbose
  initial begin
    if ($test$plusargs("verbose")) begin
      forever begin
        wait_cycles(5000);
        $display(
            "cycle %0d: queued %0d, delivered %p, pending %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d, pool %p",
            cycle, queued_cells(), sb.delivered, sb.pending(0), sb.pending(1), sb.pending(2),
            sb.pending(3), sb.pending(4), sb.pending(5), sb.pending(6), sb.pending(7), sb.pending(8
            ), pool_left);
        $display("  host: pool %0d quota %p/%p avail %p host_ready %b queues %b heads %p",
                 pool_left[8], quota_hdr, quota_data, avail_seen[8], host_ready,
                 g_out[8].u_reasm.queue_valid, g_out[8].u_reasm.queue_head);
        $display("  host: voq sizes %0d %0d %0d %0d %0d %0d %0d %0d %0d", voq[0][8].size(),
                 voq[1][8].size(), voq[2][8].size(), voq[3][8].size(), voq[4][8].size(),
                 voq[5][8].size(), voq[6][8].size(), voq[7][8].size(), voq[8][8].size());
        $display("  host: released %p left %p", g_out[8].u_reasm.u_read.g_classes.released_q,
                 g_out[8].u_reasm.u_read.g_classes.left_q);
        for (int cls = 1; cls < 3; cls++) begin
          int head;
          head = int'(g_out[8].u_reasm.queue_head[cls]);
          $display("  host: class %0d head %0d src %0d stamp %0d eligible %b", cls, head,
                   g_out[8].u_reasm.u_read.g_classes.unit_src_q[head],
                   g_out[8].u_reasm.u_read.g_classes.unit_stamp_q[head],
                   g_out[8].u_reasm.u_read.g_classes.eligible);
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    hold_reset = 1'b1;
    reset_grant = 0;
    first_grant = 0;
    cycle = 0;
    watch_ledger = 0;
    ledger_checks = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    defaults();
    case (test)
      "random": test_random();
      "mps_discard": test_mps_discard();
      "discard": test_discard();
      "pool_dbe": test_pool_dbe();
      "kill": test_kill();
      "ledger": test_ledger();
      "contain": test_contain();
      "contain_traffic": test_contain_traffic();
      "host_order": test_host_order();
      "host_quota": test_host_quota();
      "scrub": test_scrub();
      "reset": test_reset();
      "two_cell": test_two_cell();
      "two_cell_contain": test_two_cell_contain();
      "two_cell_ledger": test_two_cell_ledger();
      "short_cells": test_short_cells();
      "link_down": test_link_down();
      "contain_stalled": test_contain_stalled();
      "pool_dbe_second": test_pool_dbe_second();
      "contain_forced": test_contain_forced();
      "pool_dbe_scrub": test_pool_dbe_scrub();
      "pool_dbe_scrub_packed": test_pool_dbe_scrub_packed();
      "pool_dbe_scrub_free": test_pool_dbe_scrub_free();
      "pool_dbe_scrub_partial": test_pool_dbe_scrub_partial();
      "pool_dbe_fifo": test_pool_dbe_fifo();
      "pool_dbe_scrub_race": test_pool_dbe_scrub_race();
      "pool_dbe_scrub_other": test_pool_dbe_scrub_other();
      "pool_dbe_scrub_tail": test_pool_dbe_scrub_tail();
      default: $fatal(1, "TEST FAILED: unknown test %0s", test);
    endcase
    finish_test();
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
