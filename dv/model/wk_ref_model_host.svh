// cpu bursts at the axi subordinate

function bit single_dword(wk_axi_txn txn, wk_host_req req);
  int lane = int'(txn.addr[3:0]) & 12;
  if (txn.len != 0 || txn.size > 2) return 1'b0;
  req.offset = int'(txn.addr[11:0]) & 'hFFC;
  if (txn.write) begin
    logic [15:0] strb = txn.strb[0];
    for (int k = 0; k < 16; k++) if (strb[k] && (k < lane || k > lane + 3)) return 1'b0;
    req.be = strb[lane+:4];
    req.value = txn.data[0][8*lane+:32];
  end else begin
    int bytes = 1 << txn.size;
    if (int'(txn.addr[1:0]) + bytes > 4) return 1'b0;
    req.be = 4'(((1 << bytes) - 1) << txn.addr[1:0]);
  end
  return 1'b1;
endfunction

// the bytes of a write burst in beat order, each with its address
function void burst_bytes(wk_axi_txn txn, ref longint unsigned addrs[$],
                          ref byte unsigned values[$]);
  longint unsigned width = 64'd1 << txn.size;
  for (int beat = 0; beat <= txn.len; beat++) begin
    longint unsigned addr = txn.beat_addr(beat);
    longint unsigned lane_first = addr & 15;
    longint unsigned lane_last = ((addr & ~(width - 1)) & 15) + width - 1;
    for (longint unsigned lane = lane_first; lane <= lane_last; lane++) begin
      if (!txn.strb[beat][4'(lane)]) continue;
      addrs.push_back((addr & ~longint'(15)) + lane);
      values.push_back(txn.data[beat][8*int'(lane)+:8]);
    end
  end
endfunction

function void host_writes(wk_host_req req);
  longint unsigned addrs[$];
  byte unsigned values[$];
  int first = 0;
  burst_bytes(req.txn, addrs, values);
  while (first < addrs.size()) begin
    int last = first;
    bytes_t payload;
    wk_exp entry;
    while (last + 1 < addrs.size() && addrs[last+1] == addrs[last] + 1 &&
               (addrs[last+1] % 64'(MAX_PAYLOAD_BYTES)) != 0)
    last++;
    for (int i = first; i <= last; i++) payload.push_back(values[i]);
    entry = new_entry(
        mem_write(
            addrs[first], payload, 16'h0000, 8'h00, 1'b0, ido_request(req.port)
        ),
        HOST_PORT,
        req.port,
        STREAM_CPU_WRITE
    );
    entry.t_in = req.txn.t_addr;
    entry.host = req;
    req.requests.push_back(entry);
    if (port_blocked[req.port]) req.blocked = 1'b1;
    first = last + 1;
  end
endfunction

function void add_host_request(wk_host_req req, wk_tlp tlp, longint unsigned first_addr, int count);
  wk_exp entry = new_entry(
      tlp, HOST_PORT, req.port, req.txn.write ? STREAM_CPU_WRITE : STREAM_CPU_READ
  );
  entry.t_in = req.txn.t_addr;
  entry.any_tag = 1'b1;
  if (req.txn.t_addr > last_tagged) last_tagged = req.txn.t_addr;
  entry.host = req;
  req.requests.push_back(entry);
  req.tags.push_back(-1);
  req.ended.push_back(1'b0);
  req.bytes_left.push_back(count);
  req.first_addr.push_back(first_addr);
  req.beat_value.push_back('0);
  req.beat_known.push_back('0);
  if (unsettled(req.port)) req.blocked = 1'b1;
  if (port_blocked[req.port]) entry.uncounted = 1'b1;
endfunction

function void host_reads(wk_host_req req);
  wk_axi_txn txn = req.txn;
  longint unsigned width = 64'd1 << txn.size;
  longint unsigned aligned = txn.addr & ~(width - 1);
  bit ido = ido_request(req.port);
  if (txn.burst == 2'd0) begin
    for (int beat = 0; beat <= txn.len; beat++) begin
      int count = int'(aligned + width - txn.addr);
      add_host_request(req, mem_read(txn.addr, count, 16'h0, 8'h0, 1'b0, ido), txn.addr, count);
    end
  end else if (txn.burst == 2'd2) begin
    longint unsigned container = width * (64'(txn.len) + 1);
    longint unsigned base = txn.addr & ~(container - 1);
    add_host_request(req, mem_read(base, int'(container), 16'h0, 8'h0, 1'b0, ido), base,
                     int'(container));
  end else begin
    longint unsigned last = aligned + width * (64'(txn.len) + 1);
    int count = int'(last - txn.addr);
    add_host_request(req, mem_read(txn.addr, count, 16'h0, 8'h0, 1'b0, ido), txn.addr, count);
  end
endfunction

function void decode(wk_axi_txn txn);
  wk_host_req req = new();
  logic [63:0] addr = txn.addr;
  req.txn   = txn;
  req.write = txn.write;
  req.t_tag = txn.t_addr;
  req.port  = -1;
  if (addr >= ECAM_BASE && addr < ECAM_BASE + ECAM_SIZE) begin
    req.cfg = 1'b1;
    if (!single_dword(txn, req)) req.target = TARGET_BAD_BURST;
    else begin
      logic [7:0] bus = addr[27:20];
      logic [4:0] dev = addr[19:15];
      logic [2:0] fn = addr[14:12];
      if (bus == 0) begin
        req.target = TARGET_LOCAL_CFG;
        req.function_index = (fn == 0 && int'(dev) <= NUM_ROOT_PORTS) ? int'(dev) : -1;
      end else begin
        int port = bus_port(bus);
        if (port < 0) req.target = TARGET_NO_BUS;
        else if (bus == port_sec(port) && dev != 0) req.target = TARGET_NO_DEVICE;
        else begin
          req.target = TARGET_PORT_CFG;
          req.port   = port;
          add_host_request(req, cfg_request(
                           bus != port_sec(
                               port
                           ),
                           txn.write,
                           bus,
                           dev,
                           fn,
                           int'(addr[11:0]) & 'hFFC,
                           req.be,
                           req.value,
                           16'h0000,
                           8'h00
                           ), 64'(req.offset), 4);
        end
      end
    end
  end else if (addr >= REG_BASE && addr < REG_BASE + REG_SIZE) begin
    req.target = single_dword(txn, req) ? TARGET_REG : TARGET_BAD_BURST;
  end else begin
    req.port = address_port(addr);
    if (req.port < 0) req.target = TARGET_DECERR;
    else begin
      req.target = TARGET_PORT_MEM;
      if (txn.write) host_writes(req);
      else host_reads(req);
    end
  end
  host_reqs.push_back(req);
endfunction

// a write is decoded at its AW handshake, because the block may send the first pieces of a long
// burst before its last W beat
function void take_cpu_log();
  while (cpu_log.size() != 0) decode(cpu_log.pop_front());
endfunction

// a tlp already sized for the previous mps that is above the new one is dropped whole at the
// egress and counted there, unless it left before the change took effect
function void drop_above_mps(int port);
  int mps = port_mps(port);
  for (int src = 0; src < NUM_PORTS; src++)
  foreach (pairs[src][port][k]) begin
    wk_exp entry = pairs[src][port][k];
    longint unsigned piece;
    if (entry.done || entry.dropped) continue;
    if (entry.kind == KIND_MWR)
      piece = 4 * (entry.end_dw - entry.next_dw) > longint'(mps_previous[port]) ?
          longint'(mps_previous[port]) : 4 * (entry.end_dw - entry.next_dw);
    else if (entry.kind == KIND_CPL && !entry.zero_length && entry.status == CPL_SC)
      piece = cpl_piece_end(
          entry.next_byte, entry.data_end, mps_previous[port], port_rcb(port)
      ) - (entry.next_byte & ~longint'(3));
    else continue;
    if (piece <= longint'(mps)) continue;
    may_drop_until(entry, cycle + 64'(SETTLE_CYCLES));
    entry.count_port = port;
  end
endfunction

// configuration writes take effect at their b response
function void apply_local_write(wk_host_req req);
  wk_reg_space target;
  logic [31:0] old_value;
  if (req.target == TARGET_REG) target = blk;
  else if (req.function_index >= 0) target = space[req.function_index];
  else return;
  old_value = target.read(req.offset);
  target.write(req.offset, req.be, req.value);
  if (req.target != TARGET_LOCAL_CFG || req.function_index < 1) return;
  if (req.offset == 'h068) begin
    int port = req.function_index - 1;
    int mps_code = int'(target.value['h068/4][7:5]);
    if (mps_code > 2) target.value['h068/4][7:5] = 3'd2;
    if (target.value['h068/4][7:5] != old_value[7:5]) begin
      mps_unsettled[port] = 1'b1;
      mps_previous[port]  = 128 << (old_value[7:5] > 3'd2 ? 2 : int'(old_value[7:5]));
      if (port_mps(port) < mps_previous[port]) drop_above_mps(port);
    end
  end
  if (req.offset == 'h044 && (req.value[1:0] == 2'b01 || req.value[1:0] == 2'b10) && req.be[0])
    target.value['h044/4][1:0] = old_value[1:0];
endfunction

function logic [31:0] local_read(wk_host_req req, output logic [31:0] known);
  wk_reg_space target = req.target == TARGET_REG ? blk :
          req.function_index >= 0 ? space[req.function_index] : absent;
  known = target.known_bits(req.offset);
  return target.read(req.offset);
endfunction

// r or b beats of a local access, compared on the enabled bytes
function void check_dword(wk_host_req req, logic [31:0] expected, logic [31:0] known);
  int lane = int'(req.txn.addr[3:0]) & 12;
  logic [31:0] seen = req.txn.data[0][8*lane+:32];
  logic [31:0] mask = known & {{8{req.be[3]}}, {8{req.be[2]}}, {8{req.be[1]}}, {8{req.be[0]}}};
  if ((seen & mask) != (expected & mask))
    error($sformatf(
          "cpu %s read %h, expected %h under mask %h", req.txn.sprint(), seen, expected, mask));
endfunction

function void check_resp(wk_host_req req, logic [1:0] expected);
  foreach (req.txn.resp[i])
  if (req.txn.resp[i] != expected)
    error($sformatf(
          "cpu %s beat %0d resp %0d, expected %0d", req.txn.sprint(), i, req.txn.resp[i], expected
          ));
endfunction

// a request without a final completion must have been ended by a timeout or a blocked port
function void check_failure_time(wk_host_req req, longint unsigned when);
  longint unsigned limit = cpl_timeout_cycles();
  longint unsigned elapsed = when - req.t_tag;
  if (req.blocked) begin
    longint unsigned since = blocked_since[req.port];
    longint unsigned bound = 64'(BLOCKED_ANSWER_CYCLES);
    if (req.t_tag < since) bound = 64'(CONTAIN_SEQUENCE_CYCLES);
    else since = req.t_tag;
    if (timeout_bound_check && when - since > bound + longint'(response_slack))
      error($sformatf(
            "cpu %s to a blocked port answered after %0d cycles", req.txn.sprint(), when - since));
    return;
  end
  if (req.failed || req.purged) return;
  req.timed_out = 1'b1;
  raise(req.port, ERR_CPL_TIMEOUT);
  if (elapsed < limit)
    error($sformatf(
          "cpu %s failed after %0d cycles, before its timeout of %0d",
          req.txn.sprint(),
          elapsed,
          limit
          ));
  else if (timeout_bound_check && elapsed > limit + 64'(blk.read(
          'h010
      ) & 32'hFFFF) + 64'(SWEEP_MARGIN + response_slack))
    error($sformatf(
          "cpu %s timed out after %0d cycles, over the bound %0d + one sweep",
          req.txn.sprint(),
          elapsed,
          limit
          ));
endfunction

// requests of a failed burst that never left the host input were discarded there
function void end_host_requests(wk_host_req req);
  foreach (req.requests[k]) begin
    wk_exp entry = req.requests[k];
    if (entry.done || entry.kind == KIND_MWR) continue;
    if (req.blocked) may_drop_until(entry, cycle + 64'(DEPARTURE_LATENCY));
    else begin
      entry.host_discard = 1'b1;
      entry.t_settle = cycle + 64'(DEPARTURE_LATENCY);
    end
  end
endfunction

function bit all_ended(wk_host_req req);
  foreach (req.ended[k]) if (!req.ended[k]) return 1'b0;
  return req.ended.size() != 0;
endfunction

// expected r data of one beat of a memory read, or 0 when a byte is missing
function bit read_beat(wk_host_req req, int beat, output logic [127:0] expected);
  wk_axi_txn txn = req.txn;
  longint unsigned width = 64'd1 << txn.size;
  longint unsigned addr = txn.beat_addr(beat);
  longint unsigned lane_first = addr & 15;
  longint unsigned lane_last = ((addr & ~(width - 1)) & 15) + width - 1;
  expected = '0;
  for (longint unsigned lane = lane_first; lane <= lane_last; lane++) begin
    longint unsigned byte_addr = (addr & ~longint'(15)) + lane;
    if (txn.burst == 2'd0) begin
      if (!req.beat_known[beat][4'(lane)] || !req.ended[beat]) return 1'b0;
      expected[8*int'(lane)+:8] = req.beat_value[beat][8*int'(lane)+:8];
      continue;
    end
    if (!req.data.exists(byte_addr)) return 1'b0;
    expected[8*int'(lane)+:8] = req.data[byte_addr];
  end
  return 1'b1;
endfunction

function void check_port_read(wk_host_req req);
  bit failing = 1'b0;
  foreach (req.txn.resp[beat]) begin
    logic [127:0] expected;
    if (req.txn.resp[beat] == 2'b00) begin
      if (failing)
        error($sformatf("cpu %s beat %0d OKAY after a failed beat", req.txn.sprint(), beat));
      else if (!read_beat(req, beat, expected))
        error($sformatf("cpu %s beat %0d OKAY without completion data", req.txn.sprint(), beat));
      else if (req.txn.data[beat] != expected)
        error($sformatf(
              "cpu %s beat %0d data %h, expected %h",
              req.txn.sprint(),
              beat,
              req.txn.data[beat],
              expected
              ));
    end else begin
      if (req.txn.resp[beat] != 2'b10)
        error($sformatf("cpu %s beat %0d resp %0d", req.txn.sprint(), beat, req.txn.resp[beat]));
      if (req.txn.data[beat] != '1)
        error($sformatf(
              "cpu %s failed beat %0d data %h, expected all ones",
              req.txn.sprint(),
              beat,
              req.txn.data[beat]
              ));
      if (!failing) check_failure_time(req, req.txn.beat_cycle[beat]);
      failing = 1'b1;
    end
  end
  if (!failing && !all_ended(req))
    error($sformatf("cpu %s returned OKAY but its completions did not end", req.txn.sprint()));
endfunction

function void check_port_cfg(wk_host_req req);
  bit success = all_ended(req) && !req.failed;

  // a completion that came after the timeout could have ended the tag lost to the timeout, and
  // was then an unexpected completion
  if (success && req.t_ended >= req.t_tag + cpl_timeout_cycles() && (req.write ?
          req.txn.resp[0] == 2'b10 : req.txn.data[0][8*(int'(req.txn.addr[3:0])&12)+:32] == '1)) begin
    success = 1'b0;
    raise(req.port, ERR_UNEXPECTED_CPL);
  end
  if (!success) check_failure_time(req, req.txn.t_resp);
  if (req.write) check_resp(req, success ? 2'b00 : 2'b10);
  else begin
    logic [31:0] expected = '1;
    check_resp(req, 2'b00);
    if (success)
      for (int i = 0; i < 4; i++)
      if (req.data.exists(64'(req.offset + i))) expected[8*i+:8] = req.data[64'(req.offset+i)];
    check_dword(req, expected, '1);
  end
endfunction

// completions for the host reach it through r or b, each after the posted writes ahead of it
function void deliver_host_completions(wk_host_req req, longint unsigned when,
                                       longint unsigned upto);
  foreach (req.completions[i]) begin
    wk_exp entry = req.completions[i];
    if (entry.done || entry.next_byte >= upto) continue;
    check_order(entry, when);
    retire(entry, when);
  end
endfunction

// Completions of a read that failed because its port was blocked, and whose bytes the cpu never
// got, were discarded with the port's flush or after their tag ended. Those dropped in input p or
// while output 8 assembled them are counted at port p, and those already whole at output 8 are
// not, so each may be counted.
function void strand_host_completions(wk_host_req req);
  foreach (req.completions[i]) begin
    wk_exp entry = req.completions[i];
    if (entry.done) continue;
    may_drop_until(entry, cycle + 64'(SETTLE_CYCLES));
    entry.ambiguous = 1'b1;
  end
endfunction

function void check_host_responses();
  foreach (host_reqs[i]) begin
    wk_host_req req = host_reqs[i];
    wk_axi_txn  txn = req.txn;
    if (req.checked) continue;

    // host completions leave as their first byte is returned
    if (req.target == TARGET_PORT_MEM && !txn.write && txn.burst == 2'd1) begin
      for (int beat = req.beats_done; beat < txn.beat_cycle.size(); beat++)
      if (txn.resp[beat] == 2'b00)
        deliver_host_completions(req, txn.beat_cycle[beat],
                                 (txn.beat_addr(beat) & ~longint'(15)) + 16);
      req.beats_done = txn.beat_cycle.size();
    end
    if (!txn.done) continue;
    if (req.target == TARGET_PORT_MEM && !txn.write && txn.burst == 2'd1 && req.blocked)
      strand_host_completions(req);
    else deliver_host_completions(req, txn.t_resp, NEVER);
    req.checked = 1'b1;
    host_checked++;
    if (txn.responses != 1)
      error($sformatf("cpu %s got %0d responses", txn.sprint(), txn.responses));
    case (req.target)
      TARGET_DECERR: check_resp(req, 2'b11);
      TARGET_BAD_BURST: begin
        check_resp(req, 2'b10);
        if (!txn.write)
          foreach (txn.data[b])
          if (txn.data[b] != '1)
            error($sformatf("cpu %s bad burst beat %0d data %h", txn.sprint(), b, txn.data[b]));
      end
      TARGET_LOCAL_CFG, TARGET_REG: begin
        check_resp(req, 2'b00);
        if (txn.write) apply_local_write(req);
        else begin
          logic [31:0] known;
          logic [31:0] expected = local_read(req, known);
          check_dword(req, expected, known);
        end
      end
      TARGET_NO_BUS: begin
        check_resp(req, 2'b00);
        if (!txn.write) check_dword(req, '1, '1);
      end
      TARGET_NO_DEVICE: begin
        check_resp(req, txn.write ? 2'b10 : 2'b00);
        if (!txn.write) check_dword(req, '1, '1);
      end
      TARGET_PORT_CFG: begin
        check_port_cfg(req);
        end_host_requests(req);
      end
      TARGET_PORT_MEM: begin
        // writes are in the host input by their b response
        if (txn.write) foreach (req.requests[k]) req.requests[k].t_sure = txn.t_resp;
        if (txn.write) check_resp(req, 2'b00);
        else check_port_read(req);
        if (!txn.write) end_host_requests(req);
      end
      default: ;
    endcase
  end
  while (host_reqs.size() != 0 && host_reqs[0].checked) void'(host_reqs.pop_front());
endfunction

// completions that a root port returns for a host request
function void host_completion(int port, wk_tlp tlp);
  wk_host_req req = host_tags[tlp.cpl_tag()];
  wk_exp entry;
  int k = -1;
  int lead;
  int valid;
  longint unsigned addr;
  if (req != null && req.port == port && !req.checked)
    foreach (req.tags[i]) if (req.tags[i] == int'(tlp.cpl_tag()) && !req.ended[i]) k = i;
  if (k >= 0) begin
    addr = req.first_addr[k] + 64'(req.requests[k].tlp.request_bytes() - req.bytes_left[k]);
    if (req.cfg) addr = req.first_addr[k];
    if (tlp.byte_count() != req.bytes_left[k] || tlp.lower_addr() != (req.cfg ? 7'h0 : addr[6:0]))
      k = -1;
  end

  // a completion sent after its request must have timed out finds no request
  if (k == 0 && cycle > req.t_tag + cpl_timeout_cycles() + 64'(blk.read(
          'h010
      ) & 32'hFFFF) + 64'(SWEEP_MARGIN + response_slack))
    k = -1;
  if (k < 0) begin
    note($sformatf("port %0d: unexpected %s", port, tlp.sprint()));
    raise(port, ERR_UNEXPECTED_CPL);
    return;
  end
  entry = new_entry(tlp, port, HOST_PORT, STREAM_LINK);
  entry.host = req;
  entry.relaxed = req.cfg && req.write;
  req.completions.push_back(entry);
  req.t_ended = cycle;
  if (tlp.status() != CPL_SC || tlp.ep()) begin
    if (tlp.ep()) raise(port, ERR_POISONED);
    req.ended[k] = 1'b1;
    req.failed   = 1'b1;
    return;
  end

  // a configuration write ends with its successful completion, which carries no data
  if (req.write) begin
    req.ended[k] = 1'b1;
    return;
  end
  lead  = req.cfg ? 0 : int'(tlp.lower_addr()) & 3;
  valid = tlp.payload_bytes() - lead;
  if (valid > tlp.byte_count()) valid = tlp.byte_count();
  for (int i = 0; i < valid; i++) begin
    longint unsigned byte_addr = addr + longint'(i);
    req.data[byte_addr] = tlp.data(lead + i);
    if (!req.cfg && byte_addr >> 4 == req.first_addr[k] >> 4) begin
      req.beat_value[k][8*int'(byte_addr&15)+:8] = tlp.data(lead + i);
      req.beat_known[k][4'(byte_addr)] = 1'b1;
    end
  end
  entry.next_byte = addr;
  req.bytes_left[k] -= valid;
  if (req.bytes_left[k] <= 0) req.ended[k] = 1'b1;
endfunction

function bit ar_matches(wk_exp request, wk_axi_txn txn);
  longint unsigned start = request.tlp.address() + longint'(request.tlp.first_byte_offset());
  int count = request.tlp.request_bytes();
  return txn.addr == (start & ~longint'(15)) &&
      txn.len == int'(((start + 64'(count == 0 ? 1 : count) - 1) >> 4) - (start >> 4));
endfunction

// the axi manager: dma reads at ar, dma writes and msis at b
function void take_mem_reads();
  while (mem_read_log.size() != 0) begin
    wk_axi_txn txn = mem_read_log.pop_front();
    int port = txn.id - 16;
    wk_exp request = null;
    wk_exp cpl;
    longint unsigned start;
    int count;
    if (port < 0 || port >= NUM_ROOT_PORTS) begin
      error($sformatf("m_axi %s: ARID not 16 + port", txn.sprint()));
      continue;
    end
    // a read that a reset or containment may have flushed is passed over unless the burst is
    // its own, so the burst goes to the oldest read that must still issue
    foreach (pairs[port][HOST_PORT][k]) begin
      wk_exp entry = pairs[port][HOST_PORT][k];
      if (entry.done || entry.dropped || entry.kind != KIND_MRD) continue;
      if (entry.may_drop && !ar_matches(entry, txn)) continue;
      request = entry;
      break;
    end
    if (request == null) begin
      error($sformatf("m_axi %s with no dma read from port %0d waiting", txn.sprint(), port));
      continue;
    end
    manager_bursts.push_back(txn);
    burst_start.push_back(txn.t_addr);
    start = request.tlp.address() + longint'(request.tlp.first_byte_offset());
    count = request.tlp.request_bytes();
    if (!ar_matches(request, txn))
      error($sformatf("m_axi %s for %s", txn.sprint(), request.tlp.sprint()));
    check_order(request, txn.t_addr);
    retire(request, txn.t_addr);

    cpl = new_entry(null, HOST_PORT, port, STREAM_HOST_CPL);
    cpl.kind = KIND_CPL;
    cpl.cls = CLS_CPL;
    cpl.request = request.tlp;
    cpl.axi = txn;
    cpl.axi_base = txn.addr;
    cpl.t_in = txn.t_addr;
    cpl.ro = request.tlp.ro();
    cpl.ido = request.tlp.ido() && ido_completion(port);
    cpl.order_id = 16'h0000;
    cpl.zero_length = count == 0;
    cpl.next_byte = start;
    cpl.data_end = start + 64'(count == 0 ? 1 : count);
    cpl.bc_left = count == 0 ? 1 : count;
    cpl.status = CPL_SC;
    if (request.may_drop) may_drop_until(cpl, request.t_settle);
  end
endfunction

function bit write_matches(wk_exp entry, wk_axi_txn txn);
  longint unsigned addr = entry.next_dw << 2;
  int dwords = int'(entry.end_dw - entry.next_dw);
  int index = 0;
  longint unsigned first = NEVER;
  longint unsigned last = 0;
  for (int i = 0; i < 4 * dwords; i++) begin
    longint unsigned byte_addr = addr + longint'(i);
    longint unsigned beat = (byte_addr >> 4) - (txn.addr >> 4);
    bit enabled = entry.be[i/4][i%4];
    if (beat > longint'(txn.len)) begin
      if (enabled) return 1'b0;
      continue;
    end
    if (txn.strb[beat][4'(byte_addr)] != enabled) return 1'b0;
    if (enabled && txn.data[beat][8*int'(byte_addr&15)+:8] != entry.bytes[i]) return 1'b0;
    if (enabled && first == NEVER) first = byte_addr;
    if (enabled) last = byte_addr;
  end
  for (int beat = 0; beat <= txn.len; beat++)
  for (int lane = 0; lane < 16; lane++) begin
    longint unsigned byte_addr = txn.addr + 16 * longint'(beat) + longint'(lane);
    if (txn.strb[beat][lane] && (byte_addr < addr || byte_addr >= addr + 4 * longint'(dwords)))
      return 1'b0;
  end
  if (first == NEVER) first = addr;
  if (first == NEVER || last < first) last = first;
  index = int'((last >> 4) - (first >> 4));
  return txn.addr == (first & ~longint'(15)) && txn.len == index;
endfunction

function void take_mem_writes();
  while (mem_write_log.size() != 0) begin
    wk_axi_txn txn = mem_write_log.pop_front();
    wk_exp found = null;
    if (txn.id > NUM_ROOT_PORTS) begin
      error($sformatf("m_axi %s: AWID above 8", txn.sprint()));
      continue;
    end
    foreach (pairs[txn.id][HOST_PORT][k]) begin
      wk_exp entry = pairs[txn.id][HOST_PORT][k];
      if (entry.done || entry.kind != KIND_MWR) continue;
      if (write_matches(entry, txn)) begin
        found = entry;
        break;
      end
    end
    if (found == null) begin
      error($sformatf("m_axi %s matches no expected write from port %0d", txn.sprint(), txn.id));
      continue;
    end

    // a write can be taken from output 8 before its AW, at any time after it entered
    if (txn.id < NUM_ROOT_PORTS) begin
      manager_bursts.push_back(txn);
      burst_start.push_back(found.t_in);
    end
    check_order(found, txn.t_resp);
    retire(found, txn.t_resp);
  end
endfunction

// an msi the block sends at the end of a containment sequence
function void expect_block_msi(int port);
  logic [63:0] addr = {port_reg(port, 'h050), port_reg(port, 'h04C)};
  bytes_t payload;
  logic [31:0] value = {16'h0000, port_reg(port, 'h054) [15:0]};
  wk_exp entry;
  for (int i = 0; i < 4; i++) payload.push_back(value[8*i+:8]);
  entry = new_entry(
      mem_write(
          addr, payload, port_id(port), 8'h00, 1'b0, 1'b0
      ),
      NUM_ROOT_PORTS,
      HOST_PORT,
      STREAM_BLOCK
  );
endfunction
