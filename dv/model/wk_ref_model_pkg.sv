package wk_ref_model_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_ref_cfg_pkg::*;
  import wk_ref_pkg::*;

  // transaction-level reference model of the block, fed by the logs of the bench models
  class wk_ref;
    logic [NUM_ROOT_PORTS-1:0] link_disable;
    logic [3:0] intx;

    localparam int DISCARD_CLASSES = 3;
    localparam int BLOCKED_ANSWER_CYCLES = 512;
    localparam int SWEEP_MARGIN = 97;
    localparam int CONTAIN_SEQUENCE_CYCLES = 4096;

    // a tlp that may have been dropped by a reset, containment or an mps change is given this
    // long to turn up before a wait for idle stops waiting for it
    localparam int SETTLE_CYCLES = CONTAIN_SEQUENCE_CYCLES + BLOCKED_ANSWER_CYCLES;

    // a host request that crossed before its tag ended reaches the link within this many cycles
    // of its cpu response
    localparam int DEPARTURE_LATENCY = 256;

    // handshake of the last cpu burst that took a tag
    longint unsigned last_tagged;

    // configuration shadow: bus 0 device d is space[d], the block registers are blk
    wk_reg_space space[NUM_PORTS];
    wk_reg_space blk;
    wk_reg_space absent;

    // expected tlps of each ingress and egress pair, oldest first
    wk_exp pairs[NUM_PORTS][NUM_PORTS][$];
    longint unsigned next_seq;

    wk_host_req host_reqs[$];
    wk_host_req host_tags[256];
    wk_forwarded forwarded[NUM_ROOT_PORTS][$];

    // the model's view of each root port
    bit port_blocked[NUM_ROOT_PORTS];
    bit port_blocked_ever[NUM_ROOT_PORTS];
    longint unsigned blocked_since[NUM_ROOT_PORTS];
    longint unsigned settled_after[NUM_ROOT_PORTS];
    logic [NUM_ROOT_PORTS-1:0] link_disable_prev;
    logic [NUM_ERR-1:0] errors_seen[NUM_ROOT_PORTS];
    logic [3:0] intx_wires[NUM_ROOT_PORTS];
    int msg_dropped[NUM_ROOT_PORTS];
    bit mps_unsettled[NUM_PORTS];
    int mps_previous[NUM_PORTS];

    // Replay discards, from the packets each link carried, and the most DISCARD_REPLAY can hold.
    // The count of an entry to DL_Inactive is final from the fifth cycle after link_up falls, or
    // the fourth after link_disable rises.
    localparam int REPLAY_COUNT_CYCLES = 5;
    wk_replay_watch replay[NUM_ROOT_PORTS];
    bit link_active[NUM_ROOT_PORTS];
    int replay_maybe[NUM_ROOT_PORTS];

    // A tlp from a root port is decided at its input DECIDE_FIRST to DECIDE_LAST cycles after its
    // last receive beat. A port that comes back leaves the blocked state after the first packet
    // that can move it to DL_Active, and no later than ACTIVE_CYCLES after the last beat of such
    // a packet received once the port has sent an InitFC2 or UpdateFC DLLP or a TLP, because it
    // is past FC_INIT1 then.
    localparam int DECIDE_FIRST = 2;
    localparam int DECIDE_LAST = 16;
    localparam int ACTIVE_CYCLES = 8;
    bit returning[NUM_ROOT_PORTS];
    bit return_link_seen_down[NUM_ROOT_PORTS];
    longint unsigned return_low[NUM_ROOT_PORTS];
    longint unsigned return_high[NUM_ROOT_PORTS];
    longint unsigned return_fc_sent[NUM_ROOT_PORTS];
    bytes_t rx_bytes[NUM_ROOT_PORTS];
    wk_exp deciding[NUM_ROOT_PORTS][$];
    wk_exp undecided[NUM_ROOT_PORTS][$];

    // completions delivered for requests whose requester's port was reset after sending them,
    // table entries of such requests that an answer step freed, and those of them whose final
    // completion may have freed them first
    int stale_completions[NUM_ROOT_PORTS];
    wk_forwarded silenced[NUM_ROOT_PORTS][$];
    int silent_maybe[NUM_ROOT_PORTS];
    int answer_maybe_dropped[NUM_ROOT_PORTS];

    // results
    int delivered;
    int dropped_certain[NUM_ROOT_PORTS][DISCARD_CLASSES];
    int dropped_maybe[NUM_ROOT_PORTS][DISCARD_CLASSES];
    int dropped_bridge[NUM_ROOT_PORTS][DISCARD_CLASSES];
    int answered_ur;
    int table_answers[NUM_ROOT_PORTS];
    int host_checked;
    int host_discards_min;
    int host_discards_max;
    int host_uncorrectable_max;
    int poisoned_completions;
    bit timeout_bound_check;
    bit strict_discard;
    int response_slack;

    // dma reads outstanding on AXI at a containment or port reset end as stale responses
    bit stale_axi_reads;

    // The closures of each root port, as the model sees them, and the AXI manager bursts of the
    // root ports with the first cycle at which the bridge can hold each. A response within
    // CLOSURE_SLACK cycles of a closure may fall on either side of it, because the bridge takes
    // the closure from the containment unit through a register and the model takes it from the
    // link or from link_disable.
    localparam int CLOSURE_SLACK = 16;
    longint unsigned closures[NUM_ROOT_PORTS][$];
    wk_axi_txn manager_bursts[$];
    longint unsigned burst_start[$];
    int stale_low;
    int stale_high;
    int bridge_max;
    int stale_reads[NUM_ROOT_PORTS];
    int stale_beats[NUM_ROOT_PORTS];

    // configuration fields
    function logic [31:0] port_reg(int port, int offset);
      return space[port+1].read(offset);
    endfunction

    function int port_mps(int port);
      int code;
      if (port == HOST_PORT) return MAX_PAYLOAD_BYTES;
      code = int'(port_reg(port, 'h068) >> 5) & 7;
      return 128 << (code > 2 ? 2 : code);
    endfunction

    function int port_rcb(int port);
      return (port_reg(port, 'h070) & 32'h8) != 0 ? 128 : 64;
    endfunction

    function bit port_mse(int port);
      return (port_reg(port, 'h004) & 32'h2) != 0;
    endfunction

    function bit port_bme(int port);
      return (port_reg(port, 'h004) & 32'h4) != 0;
    endfunction

    function logic [7:0] port_sec(int port);
      return 8'(port_reg(port, 'h018) >> 8);
    endfunction

    function logic [7:0] port_sub(int port);
      return 8'(port_reg(port, 'h018) >> 16);
    endfunction

    function bit ido_request(int port);
      return (port_reg(port, 'h088) & 32'h100) != 0;
    endfunction

    function bit ido_completion(int port);
      return (port_reg(port, 'h088) & 32'h200) != 0;
    endfunction

    function longint unsigned cpl_timeout_cycles();
      longint unsigned prescale = 64'(blk.read('h010) & 32'hFFFF);
      longint unsigned ticks = 64'(blk.read('h014) & 32'hFF_FFFF);
      if (ticks == 0) ticks = 1;
      return (prescale + 1) * ticks;
    endfunction

    function bit claims_address(int port, logic [63:0] addr);
      logic [31:0] window = port_reg(port, 'h020);
      logic [31:0] pref = port_reg(port, 'h024);
      logic [63:0] base;
      logic [63:0] limit;
      if (!port_mse(port)) return 1'b0;
      base  = {32'h0, window[15:4], 20'h0};
      limit = {32'h0, window[31:20], 20'hF_FFFF};
      if (base <= limit && addr >= base && addr <= limit) return 1'b1;
      base  = {port_reg(port, 'h028), pref[15:4], 20'h0};
      limit = {port_reg(port, 'h02C), pref[31:20], 20'hF_FFFF};
      if (base <= limit && addr >= base && addr <= limit) return 1'b1;
      return 1'b0;
    endfunction

    function int address_port(logic [63:0] addr);
      for (int p = 0; p < NUM_ROOT_PORTS; p++) if (claims_address(p, addr)) return p;
      return -1;
    endfunction

    function int bus_port(logic [7:0] bus);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
      if (port_sec(p) != 0 && bus >= port_sec(p) && bus <= port_sub(p)) return p;
      return -1;
    endfunction

    function bit unsettled(int port);
      return port_blocked[port] || cycle < settled_after[port];
    endfunction

    function void may_drop_until(wk_exp entry, longint unsigned settle);
      entry.may_drop = 1'b1;
      if (entry.t_settle == NEVER || settle > entry.t_settle) entry.t_settle = settle;
    endfunction

    function void blocked_by(wk_exp entry, int port, longint unsigned settle);
      if (!entry.done && !entry.dropped && entry.block_port < 0) entry.block_port = port;
      may_drop_until(entry, settle);
    endfunction

    // an undelivered entry whose drop is still possible holds a wait for idle until it settles
    function bit in_flight(wk_exp entry);
      if (entry.done || entry.dropped) return 1'b0;
      if (entry.may_drop || entry.host_discard) return cycle < entry.t_settle;
      return 1'b1;
    endfunction

    // errors the tests expect in ERR_STATUS
    function void raise(int port, wk_err_e err);
      errors_seen[port][err] = 1'b1;
    endfunction

    // entries
    function wk_exp new_entry(wk_tlp tlp, int src, int dst, stream_e stream);
      wk_exp entry = new();
      entry.tlp = tlp;
      entry.src = src;
      entry.dst = dst;
      entry.stream = stream;
      entry.seq = next_seq++;
      entry.t_in = cycle;
      entry.t_sure = NEVER;
      entry.t_out = NEVER;
      if (tlp != null) begin
        entry.kind = tlp.kind();
        entry.cls = tlp.cls();
        entry.ro = tlp.ro();
        entry.ido = tlp.ido();
        entry.order_id = entry.kind == KIND_CPL ? tlp.cpl_id() : tlp.req_id();
        if (entry.kind == KIND_MWR) begin
          int dwords = tlp.length_dw();
          entry.next_dw = tlp.address() >> 2;
          entry.end_dw  = entry.next_dw + longint'(dwords);
          for (int i = 0; i < dwords; i++)
          entry.be.push_back(
              dwords == 1 ? tlp.first_be() : i == 0 ? tlp.first_be() :
                                 i == dwords - 1 ? tlp.last_be() : 4'hF);
          for (int i = 0; i < 4 * dwords; i++) entry.bytes.push_back(tlp.data(i));
        end else if (entry.kind == KIND_CPL) begin
          int lead = int'(tlp.lower_addr()) & 3;
          int valid = tlp.payload_bytes() - lead;
          if (valid > tlp.byte_count()) valid = tlp.byte_count();
          if (!tlp.has_data()) valid = 0;
          entry.next_byte = longint'(tlp.lower_addr());
          entry.data_end = entry.next_byte + longint'(valid);
          entry.bc_left = tlp.byte_count();
          entry.status = tlp.status();
          for (int i = 0; i < valid; i++) entry.bytes.push_back(tlp.data(lead + i));
        end
      end
      if (dst < NUM_ROOT_PORTS) entry.split_mps = port_mps(dst);
      if (dst < NUM_ROOT_PORTS && src < NUM_ROOT_PORTS && src != dst) begin
        if (returning[dst]) decide_on_return(entry, dst);
        else if (unsettled(src)) blocked_by(entry, src, cycle + 64'(SETTLE_CYCLES));
      end else if (dst < NUM_ROOT_PORTS && unsettled(dst))
        blocked_by(entry, dst, cycle + 64'(SETTLE_CYCLES));
      else if (src < NUM_ROOT_PORTS && unsettled(src))
        blocked_by(entry, src, cycle + 64'(SETTLE_CYCLES));
      pairs[src][dst].push_back(entry);
      return entry;
    endfunction

    // a tlp from a peer toward a port that is blocked or coming back, whose input decides it
    function void decide_on_return(wk_exp entry, int port);
      if (entry.deciding_port == port) return;
      entry.risk_before = entry.may_drop;
      entry.deciding_port = port;
      blocked_by(entry, port, cycle + 64'(SETTLE_CYCLES));
      deciding[port].push_back(entry);
    endfunction

    // The input decides a tlp against the blocked state of its destination in that cycle. One
    // decided while the port is blocked is discarded, or answered with ur if it is a peer
    // request. One decided after the port is back is forwarded, and between the two bounds
    // either may happen.
    function void decide_returns();
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        if (returning[port] && return_high[port] != NEVER && cycle > return_high[port])
          returning[port] = 1'b0;
        for (int k = deciding[port].size() - 1; k >= 0; k--) begin
          wk_exp entry = deciding[port][k];
          longint unsigned first;
          longint unsigned last;
          if (entry.done || entry.dropped || entry.ambiguous || entry.tlp == null) begin
            deciding[port].delete(k);
            continue;
          end
          if (entry.tlp.rx_done == 0) continue;
          first = entry.tlp.rx_done + 64'(DECIDE_FIRST);
          last  = entry.tlp.rx_done + 64'(DECIDE_LAST);
          if (return_low[port] == NEVER ? cycle > last : last < return_low[port]) begin
            // one queued before the block may still be cut off on the link, and is left for the
            // flush at the link's return
            if (first < blocked_since[port]) entry.deciding_port = -1;
            else if (entry.cls == CLS_NP) entry.decided_blocked = 1'b1;
            else begin
              entry.dropped = 1'b1;
              if (entry.kind == KIND_CPL && entry.final_piece) completion_discarded(entry);
            end
            deciding[port].delete(k);
          end else if (return_high[port] != NEVER && first > return_high[port]) begin
            if (!entry.risk_before && closure_from(entry.src, entry.t_in) == NEVER) begin
              entry.may_drop = 1'b0;
              entry.block_port = -1;
              entry.t_settle = NEVER;
            end
            deciding[port].delete(k);
          end else if (return_high[port] != NEVER) begin
            entry.return_low  = return_low[port];
            entry.return_high = return_high[port];
            undecided[port].push_back(entry);
            deciding[port].delete(k);
          end
        end
      end
    endfunction

    // A packet that can move a port in DL_Init to DL_Active: an InitFC2 or UpdateFC DLLP, or a
    // TLP with a good LCRC.
    function bit activates(const ref bytes_t bytes, input bit tlp);
      int size = bytes.size();
      if (tlp) begin
        if (size < 18) return 1'b0;
        return crc32(bytes, 0, size - 4) == get_le32(bytes, size - 4);
      end
      if (size != 6 || {bytes[5], bytes[4]} != crc16(bytes, 4)) return 1'b0;
      return bytes[0][7:6] == 2'b11 || bytes[0][7:6] == 2'b10;
    endfunction

    // the return of a blocked port, bracketed from its link boundary
    function void watch_return(int port, bit up, bit rx_beat, bit rx_sop, bit rx_eop, bit rx_tlp,
                               int rx_nbytes, logic [BEAT_W-1:0] rx_data, bit tx_taken,
                               bit tx_sop, bit tx_tlp, logic [7:0] tx_kind);
      if (!returning[port]) return;
      if (!up) begin
        return_link_seen_down[port] = 1'b1;
        rx_bytes[port].delete();
        return;
      end
      if (!return_link_seen_down[port]) return;
      if (tx_taken && tx_sop && return_fc_sent[port] == NEVER &&
          (tx_tlp || tx_kind[7:6] == 2'b11 || tx_kind[7:6] == 2'b10))
        return_fc_sent[port] = cycle;
      if (!rx_beat) return;
      if (rx_sop) rx_bytes[port].delete();
      for (int k = 0; k < (rx_eop ? rx_nbytes : BEAT_BYTES); k++)
        rx_bytes[port].push_back(rx_data[8*k+:8]);
      if (!rx_eop || !activates(rx_bytes[port], rx_tlp)) return;
      if (return_low[port] == NEVER) return_low[port] = cycle;
      if (return_fc_sent[port] != NEVER && return_high[port] == NEVER) begin
        return_high[port] = cycle + 64'(ACTIVE_CYCLES);
        note($sformatf("port %0d: leaves the blocked state between %0d and %0d", port,
                       return_low[port], return_high[port]));
      end
    endfunction

    // ur completion the block forms for a rejected or stranded request
    function wk_tlp ur_completion(wk_tlp request, int port, int byte_count, logic [6:0] lower_addr);
      bytes_t none;
      wk_tlp cpl = completion(
          port_id(
              port
          ),
          CPL_UR,
          byte_count,
          request.req_id(),
          request.tag(),
          lower_addr,
          none,
          request.ro(),
          request.ido() && ido_completion(
              port)
      );
      cpl.b[1][6:4] = request.tc();
      return cpl;
    endfunction

    function void ur_for(wk_tlp request, int port);
      wk_tlp cpl;
      if (request.kind() == KIND_MRD)
        cpl = ur_completion(
            request,
            port,
            request.request_bytes() == 0 ? 1 : request.request_bytes(),
            7'(request.address() + 64'(request.first_byte_offset()))
        );
      else cpl = ur_completion(request, port, 4, 7'h0);
      void'(new_entry(cpl, port, port, STREAM_BLOCK));
    endfunction

    // ordering
    function bit comes_before(wk_exp earlier, wk_exp later);
      if (earlier.stream == later.stream && earlier.src == later.src)
        return earlier.seq < later.seq;
      return earlier.t_sure < later.t_in;
    endfunction

    // completions for cpu requests of different ids, or on different axi channels, reach the
    // cpu in any order, so their order inside the block is not seen
    function bit apart_at_host(wk_exp earlier, wk_exp later);
      if (earlier.kind != KIND_CPL || later.kind != KIND_CPL) return 1'b0;
      if (earlier.host == null || later.host == null || earlier.host == later.host) return 1'b0;
      return earlier.host.txn.id != later.host.txn.id ||
          earlier.host.txn.write != later.host.txn.write;
    endfunction

    function void check_order(wk_exp later, longint unsigned when);
      wk_exp pending[$] = pairs[later.src][later.dst];
      logic [15:0] posted_ids[$];
      foreach (pending[k]) begin
        wk_exp earlier = pending[k];
        bit allowed;
        if (earlier == later) break;
        if (earlier.done || earlier.dropped || earlier.may_drop || !comes_before(earlier, later))
          continue;
        if (earlier.cls == CLS_P) posted_ids.push_back(earlier.order_id);
      end
      foreach (pending[k]) begin
        wk_exp earlier = pending[k];
        bit allowed;
        if (earlier == later) break;
        if (earlier.done || earlier.dropped || earlier.may_drop || !comes_before(earlier, later))
          continue;
        if (earlier.cls == CLS_P) begin
          bit id_clear = 1'b1;
          foreach (posted_ids[i]) if (posted_ids[i] == later.order_id) id_clear = 1'b0;
          if (later.cls == CLS_P) allowed = 1'b0;
          else if (later.cls == CLS_NP) allowed = later.ido && id_clear;
          else allowed = later.ro || later.relaxed || (later.ido && id_clear);
        end else allowed = earlier.cls != later.cls || apart_at_host(earlier, later);
        if (!allowed)
          error($sformatf(
                "ordering: %s left at %0d ahead of %s", later.sprint(), when, earlier.sprint()));
      end
    endfunction

    function void retire(wk_exp entry, longint unsigned when);
      entry.done  = 1'b1;
      entry.t_out = when;
      delivered++;
      foreach (pairs[entry.src][entry.dst][k])
      if (pairs[entry.src][entry.dst][k] == entry) begin
        pairs[entry.src][entry.dst].delete(k);
        break;
      end
    endfunction

    `include "wk_ref_model_host.svh"
    `include "wk_ref_model_link.svh"

    // state after a block reset
    function void reset_model();
      for (int d = 0; d < NUM_PORTS; d++)
      space[d] = d == 0 ? host_bridge_space() : root_port_space(d - 1);
      blk = block_register_space();
      absent = new();
      absent.present = 1'b0;
      for (int s = 0; s < NUM_PORTS; s++) for (int d = 0; d < NUM_PORTS; d++) pairs[s][d].delete();
      host_reqs.delete();
      last_tagged = 0;
      foreach (host_tags[i]) host_tags[i] = null;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        forwarded[p].delete();
        replay[p] = new();
        link_active[p] = 1'b0;
        replay_maybe[p] = 0;
        port_blocked[p] = 1'b1;
        port_blocked_ever[p] = 1'b0;
        settled_after[p] = 0;
        errors_seen[p] = '0;
        intx_wires[p] = 4'h0;
        msg_dropped[p] = 0;
        table_answers[p] = 0;
        returning[p] = 1'b0;
        return_link_seen_down[p] = 1'b0;
        return_low[p] = NEVER;
        return_high[p] = NEVER;
        return_fc_sent[p] = NEVER;
        rx_bytes[p].delete();
        deciding[p].delete();
        undecided[p].delete();
        stale_completions[p] = 0;
        silenced[p].delete();
        silent_maybe[p] = 0;
        answer_maybe_dropped[p] = 0;
        stale_reads[p] = 0;
        stale_beats[p] = 0;
        closures[p].delete();
        for (int c = 0; c < DISCARD_CLASSES; c++) begin
          dropped_certain[p][c] = 0;
          dropped_maybe[p][c]   = 0;
        end
      end
      foreach (mps_unsettled[d]) mps_unsettled[d] = 1'b0;
      host_discards_min = 0;
      host_discards_max = 0;
      manager_bursts.delete();
      burst_start.delete();
      cpu_log.delete();
      mem_write_log.delete();
      mem_read_log.delete();
      link_log.delete();
    endfunction

    function new();
      timeout_bound_check = 1'b0;
      strict_discard = 1'b0;
      stale_axi_reads = 1'b0;
      response_slack = 64;
      reset_model();
    endfunction

    // one cycle of observations, taken at the falling edge after the models have logged them
    function void step();
      take_link_log();
      take_cpu_log();
      take_mem_reads();
      check_host_responses();
      take_mem_writes();
      decide_returns();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (link_disable[p] && !link_disable_prev[p]) port_down(p);
      end
      link_disable_prev = link_disable;
    endfunction

    function void dump_pending(int limit);
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++) begin
        int shown = 0;
        foreach (pairs[s][d][k]) begin
          if (!in_flight(pairs[s][d][k]) || shown >= limit) continue;
          $display("pending since %0d: %s", pairs[s][d][k].t_in, pairs[s][d][k].sprint());
          shown++;
        end
      end
      foreach (host_reqs[i])
      if (!host_reqs[i].checked && i < 4 * limit)
        $display(
            "host burst waits since %0d: %s", host_reqs[i].txn.t_addr, host_reqs[i].txn.sprint()
        );
    endfunction

    // entries and bursts still in flight
    function int pending_count();
      int count = 0;
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[s][d][k]) if (in_flight(pairs[s][d][k])) count++;
      foreach (host_reqs[i]) if (!host_reqs[i].checked) count++;
      return count;
    endfunction

    // completions toward a root port are cut at its mps and rcb
    function int completion_pieces_left(wk_exp entry);
      longint unsigned next = entry.next_byte;
      int pieces = 0;
      int mps;
      if (entry.dst >= NUM_ROOT_PORTS) return 1;
      mps = entry.axi == null && entry.split_mps != 0 ? entry.split_mps : port_mps(entry.dst);
      while (next < entry.data_end) begin
        next = cpl_piece_end(next, entry.data_end, mps, port_rcb(entry.dst));
        pieces++;
      end
      return pieces == 0 ? 1 : pieces;
    endfunction

    // a held write toward a root port was cut into pieces at the store, and each piece is a tlp
    // of its own, so a discard counts the pieces it has not yet delivered
    function int write_pieces_left(wk_exp entry);
      longint unsigned next = 4 * entry.next_dw;
      longint unsigned finish = 4 * entry.end_dw;
      longint unsigned mps;
      int pieces = 0;
      if (entry.kind != KIND_MWR || entry.dst >= NUM_ROOT_PORTS) return 1;
      mps = longint'(entry.split_mps != 0 ? entry.split_mps : port_mps(entry.dst));
      if (4 * longint'(entry.tlp.length_dw()) <= mps) return 1;
      while (next < finish) begin
        next = (next / mps + 1) * mps;
        pieces++;
      end
      return pieces == 0 ? 1 : pieces;
    endfunction

    function bit axi_data_before(wk_axi_txn txn, longint unsigned when);
      if (txn.beat_cycle.size() <= txn.len) return 1'b0;
      foreach (txn.beat_cycle[i]) if (txn.beat_cycle[i] >= when) return 1'b0;
      return 1'b1;
    endfunction

    // entries still in flight that only a reset, containment or departure check could drop, so
    // that pending_count() equals this count once nothing else is in flight
    function int undecided_count();
      int count = 0;
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[s][d][k]) begin
        wk_exp entry = pairs[s][d][k];
        if (in_flight(entry) && (entry.may_drop || entry.host_discard)) count++;
      end
      return count;
    endfunction

    // Once a flush has ended and nothing else is in flight, an entry that may have been dropped
    // and was not delivered was dropped. It stays in the discard count, and a delivery of it
    // from now on matches nothing and is an error.
    function void settle_dropped();
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[s][d][k])
      if (!pairs[s][d][k].done && pairs[s][d][k].may_drop) pairs[s][d][k].dropped = 1'b1;
    endfunction

    // the port whose counters take an undelivered entry, or -1 for none
    function int discard_port(wk_exp entry);
      int port;
      if (entry.done || entry.stale || entry.host_discard) return -1;
      if (!entry.may_drop || entry.uncounted || entry.host_uncorrectable) return -1;
      if (entry.count_port >= 0) port = entry.count_port;
      else if (entry.block_port >= 0) port = entry.block_port;
      else port = (entry.dst < NUM_ROOT_PORTS && entry.src != entry.dst &&
                   port_blocked_ever[entry.dst]) ? entry.dst : entry.src;
      if (port >= NUM_ROOT_PORTS) port = entry.dst;
      if (port >= NUM_ROOT_PORTS) return -1;
      return port;
    endfunction

    // the entries behind one discard counter, for a test whose counter disagrees
    function void show_discards(int port, int cls);
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[s][d][k]) begin
        wk_exp entry = pairs[s][d][k];
        if (discard_port(entry) != port || int'(entry.cls) != cls) continue;
        $display("  counted since %0d%s%s%s: %s", entry.t_in, entry.ambiguous ? ", ambiguous" : "",
                 entry.may_count_twice ? ", maybe twice" : "", entry.axi != null ? $sformatf(
                 ", %0d pieces", completion_pieces_left(entry)) : "", entry.sprint());
      end
      if (cls == int'(CLS_NP))
        $display("  forwarded-request table answers: %0d, and %0d freed unanswered or by their completion",
                 table_answers[port], silent_maybe[port]);
      $display("  certain %0d, maybe %0d, of which the host bridge may hold %0d",
               dropped_certain[port][cls], dropped_maybe[port][cls], dropped_bridge[port][cls]);
    endfunction

    // undelivered entries by the port whose reset or containment dropped them
    function void count_discards();
      host_discards_min = 0;
      host_discards_max = 0;
      host_uncorrectable_max = 0;
      bridge_max = 0;
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
      for (int c = 0; c < DISCARD_CLASSES; c++) begin
        dropped_certain[p][c] = 0;
        dropped_maybe[p][c]   = 0;
        dropped_bridge[p][c]  = 0;
      end
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[s][d][k]) begin
        wk_exp entry = pairs[s][d][k];
        int port;
        int pieces;
        if (entry.done || entry.stale) continue;
        if (entry.host_discard) begin
          host_discards_max++;
          if (entry.host.timed_out) host_discards_min++;
          continue;
        end
        if (!entry.may_drop || entry.uncounted) continue;
        if (entry.host_uncorrectable) begin
          host_uncorrectable_max += entry.axi != null ? completion_pieces_left(entry) :
              write_pieces_left(entry);
          continue;
        end
        port = discard_port(entry);
        if (port < 0) continue;

        // completions that the host port forms from one axi read are as many tlps as the read
        // has pieces left, and a read whose data was still arriving when the port was blocked
        // may have formed only some of them
        if (entry.axi != null) begin
          pieces = completion_pieces_left(entry);
          dropped_maybe[port][int'(entry.cls)] += pieces;
          bridge_max += pieces;
          if (!entry.ambiguous && axi_data_before(entry.axi, blocked_since[port]))
            dropped_bridge[port][int'(entry.cls)] += pieces;
          continue;
        end

        // a write or completion toward a root port is counted per piece that has not left
        pieces = entry.kind == KIND_MWR ? write_pieces_left(entry) :
            entry.kind == KIND_CPL ? completion_pieces_left(entry) : 1;

        // a dma read released at output 8, and a completion built before the closure that has
        // not entered input 8, are dropped in the host bridge and counted in HOST_STALE instead
        if (entry.ambiguous) dropped_maybe[port][int'(entry.cls)] += pieces;
        else if (entry.kind == KIND_MRD && d == HOST_PORT) begin
          dropped_maybe[port][int'(entry.cls)]++;
          dropped_bridge[port][int'(entry.cls)]++;
          bridge_max++;
        end else dropped_certain[port][int'(entry.cls)] += pieces;
        if (entry.may_count_twice) dropped_maybe[port][int'(entry.cls)]++;
      end

      // each forwarded-request table entry answered with ur, or freed without an answer, counts
      // as a non-posted discard
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        dropped_certain[p][int'(CLS_NP)] += table_answers[p];
        dropped_maybe[p][int'(CLS_NP)] += silent_maybe[p];
        dropped_maybe[p][int'(CLS_CPL)] += answer_maybe_dropped[p];
      end
    endfunction

    // the earliest closure of a port at or after a cycle, or NEVER
    function longint unsigned closure_from(int port, longint unsigned from);
      foreach (closures[port][i]) if (closures[port][i] >= from) return closures[port][i];
      return NEVER;
    endfunction

    // Stale responses of the AXI manager: each R beat and B response that a closure of its port
    // leaves outstanding, once however many closures it waits through. The count is certain for
    // a burst issued CLOSURE_SLACK cycles before a closure and a response that many after it.
    function void count_stale();
      stale_low  = 0;
      stale_high = 0;
      foreach (manager_bursts[i]) begin
        wk_axi_txn txn = manager_bursts[i];
        int port = txn.write ? txn.id : txn.id - 16;
        longint unsigned sure = closure_from(port, txn.t_addr + CLOSURE_SLACK);
        longint unsigned maybe = closure_from(
            port, burst_start[i] > CLOSURE_SLACK ? burst_start[i] - CLOSURE_SLACK : 0
        );
        if (maybe == NEVER) continue;
        if (txn.write) begin
          if (!txn.done) continue;
          if (sure != NEVER && txn.t_resp > sure + CLOSURE_SLACK) stale_low++;
          if (txn.t_resp + CLOSURE_SLACK >= maybe) stale_high++;
          continue;
        end
        foreach (txn.beat_cycle[k]) begin
          if (sure != NEVER && txn.beat_cycle[k] > sure + CLOSURE_SLACK) stale_low++;
          if (txn.beat_cycle[k] + CLOSURE_SLACK >= maybe) stale_high++;
        end
      end
    endfunction

    // end of test: every entry delivered or dropped by a reset or containment, and counted
    function void final_check();
      foreach (undecided[port])
      foreach (undecided[port][k]) begin
        wk_exp entry = undecided[port][k];
        note($sformatf(
             "port %0d: decided either way, last beat at %0d from the return's bounds %0d, %s: %s",
             port,
             longint'(entry.tlp.rx_done) - longint'(entry.return_low),
             longint'(entry.return_high) - longint'(entry.return_low),
             entry.done ? "delivered" : "not delivered",
             entry.sprint()
             ));
      end
      count_discards();
      for (int s = 0; s < NUM_PORTS; s++)
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[s][d][k]) begin
        wk_exp entry = pairs[s][d][k];
        if (!entry.done && !entry.may_drop && !entry.host_discard)
          error($sformatf("lost: %s, entered at %0d", entry.sprint(), entry.t_in));
      end
      foreach (host_reqs[i])
      if (!host_reqs[i].checked)
        error($sformatf(
              "cpu %s has no response, handshake at %0d",
              host_reqs[i].txn.sprint(),
              host_reqs[i].txn.t_addr
              ));
    endfunction

    // the intx outputs follow the virtual wires of the ports
    function void check_intx();
      logic [3:0] expected = '0;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) expected |= intx_wires[p];
      if (intx !== expected) error($sformatf("intx is %b, expected %b", intx, expected));
    endfunction

    // completions still to come from the axi reads toward a port may be poisoned
    function void may_poison_reads(int port);
      foreach (pairs[HOST_PORT][port][k]) begin
        wk_exp entry = pairs[HOST_PORT][port][k];
        if (!entry.done && !entry.dropped && entry.axi != null) entry.may_poison = 1'b1;
      end
    endfunction

    // The host input reinitializes after a double-bit error in its queue memories. Whatever it
    // holds may be gone: posted writes and completions are counted in HOST_UNCORRECTABLE, and
    // the requests are ended by the tracker and counted nowhere. Returns how many are at risk.
    function int host_input_reinit();
      int count = 0;
      for (int d = 0; d < NUM_PORTS; d++)
      foreach (pairs[HOST_PORT][d][k]) begin
        wk_exp entry = pairs[HOST_PORT][d][k];
        if (entry.done || entry.dropped) continue;
        may_drop_until(entry, cycle + 64'(SETTLE_CYCLES));
        if (entry.cls == CLS_NP) begin
          entry.uncounted = 1'b1;
          if (entry.host != null) entry.host.purged = 1'b1;
        end else entry.host_uncorrectable = 1'b1;
        count++;
      end
      return count;
    endfunction

    // mps changes settle once the tlps sized before them have left
    function void settle_mps();
      foreach (mps_unsettled[d]) mps_unsettled[d] = 1'b0;
    endfunction


  endclass

  wk_ref ref_model;

endpackage
