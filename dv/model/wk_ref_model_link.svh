// tlps that the link partners hand to the block and take from it

function bit crosses_4k(wk_tlp tlp);
  longint unsigned first = tlp.address();
  longint unsigned last = first + 4 * longint'(tlp.length_dw()) - 1;
  return (first >> 12) != (last >> 12);
endfunction

function void take_message(int port, wk_tlp tlp);
  logic [2:0] route = 3'(tlp.typ());
  logic [7:0] code = tlp.msg_code();
  int target = -1;
  if (route == MSG_ROUTE_BCAST) begin
    raise(port, ERR_UNSUPPORTED);
    return;
  end
  if (route == MSG_ROUTE_ID) target = bus_port(tlp.dest_id() [15:8]);
  if (route == MSG_ROUTE_ADDR) target = address_port(tlp.address());
  if (target >= 0 && target != port) begin
    void'(new_entry(tlp, port, target, STREAM_LINK));
    return;
  end
  if (code >= MSG_ASSERT_INTA && code <= MSG_ASSERT_INTD)
    intx_wires[port][2'(code-MSG_ASSERT_INTA)] = 1'b1;
  else if (code >= MSG_DEASSERT_INTA && code <= MSG_DEASSERT_INTD)
    intx_wires[port][2'(code-MSG_DEASSERT_INTA)] = 1'b0;
  else if (code == MSG_ERR_COR) raise(port, ERR_MSG_COR);
  else if (code == MSG_ERR_NONFATAL) raise(port, ERR_MSG_NONFATAL);
  else if (code == MSG_ERR_FATAL || code == 8'h32) raise(port, ERR_MSG_FATAL);
  else if (code == 8'h18 || code == 8'h1A || code == 8'h1B || code == 8'h7F) msg_dropped[port]++;
  else raise(port, ERR_UNSUPPORTED);
endfunction

// A completion from port p goes to the peer that claims its requester's bus. Whether it matches a
// request the peer sent to p decides only whether it frees a table entry.
function void peer_completion(int port, wk_tlp tlp);
  int target = bus_port(tlp.cpl_req_id() [15:8]);
  wk_forwarded request = null;
  wk_exp entry;
  if (target < 0 || target == port) begin
    raise(port, ERR_UNEXPECTED_CPL);
    return;
  end
  foreach (forwarded[port][i])
  if (forwarded[port][i].req_id == tlp.cpl_req_id() && forwarded[port][i].tag == tlp.cpl_tag() &&
          forwarded[port][i].requester_port == target && !forwarded[port][i].final_taken)
    request = forwarded[port][i];
  if (tlp.ep()) raise(port, ERR_POISONED);
  entry = new_entry(tlp, port, target, STREAM_LINK);
  if (request == null) begin
    note($sformatf("port %0d: peer %s matches no table entry", port, tlp.sprint()));
    return;
  end
  entry.forward = request;
  entry.final_piece = tlp.status() != CPL_SC ||
      entry.data_end - entry.next_byte >= longint'(tlp.byte_count());
  request.completions.push_back(entry);

  // the table entry stays until the final completion has left, so that a containment in between
  // can still answer the request
  if (entry.final_piece) request.final_taken = 1'b1;
endfunction

// a forwarded request leaves the table once its final completion is delivered
function void completion_delivered(wk_exp entry);
  wk_forwarded request = entry.forward;
  int count;
  if (request == null) return;
  count = int'(entry.data_end - longint'(entry.tlp.lower_addr()));
  request.bytes_left -= count;
  request.next_byte += 64'(count);
  if (!entry.final_piece) return;
  foreach (forwarded[request.target_port][i])
  if (forwarded[request.target_port][i] == request) begin
    forwarded[request.target_port].delete(i);
    break;
  end
endfunction

// a final completion discarded at its blocked requester port still frees its table entry
function void completion_discarded(wk_exp entry);
  wk_forwarded request = entry.forward;
  if (request == null) return;
  foreach (forwarded[request.target_port][i])
  if (forwarded[request.target_port][i] == request) begin
    forwarded[request.target_port].delete(i);
    break;
  end
endfunction

// the ingress checks and routing of a tlp from root port p
function void ingress(int port, wk_tlp tlp);
  kind_e kind = tlp.kind();
  logic [4:0] typ = tlp.typ();
  int target;

  // malformed
  if (tlp.fmt() == FMT_PREFIX || tlp.tc() != 3'd0 || tlp.payload_bytes() > port_mps(
          port
      ) || ((kind == KIND_MWR || kind == KIND_MRD) && crosses_4k(
          tlp
      ))) begin
    raise(port, ERR_MALFORMED);
    return;
  end

  // unsupported requests
  if (kind == KIND_IO || typ == TYPE_MEM_LOCKED || typ == TYPE_FETCH_ADD || typ == TYPE_SWAP ||
          typ == TYPE_CAS || kind == KIND_CFG_RD || kind == KIND_CFG_WR) begin
    raise(port, ERR_UNSUPPORTED);
    if (tlp.cls() == CLS_NP) ur_for(tlp, port);
    return;
  end
  if (kind == KIND_MSG) begin
    take_message(port, tlp);
    return;
  end
  if (kind == KIND_MWR || kind == KIND_MRD) begin
    target = address_port(tlp.address());
    if (!port_bme(port) || target == port) begin
      raise(port, ERR_UNSUPPORTED);
      if (kind == KIND_MRD) ur_for(tlp, port);
      return;
    end
    if (target < 0) target = HOST_PORT;
    if (tlp.ep()) begin
      raise(port, ERR_POISONED);
      if (target == HOST_PORT) begin
        if (kind == KIND_MRD) ur_for(tlp, port);
        return;
      end
    end
    void'(new_entry(tlp, port, target, STREAM_LINK));
    return;
  end
  if (kind == KIND_CPL) begin
    if (tlp.cpl_req_id() == 16'h0000) host_completion(port, tlp);
    else peer_completion(port, tlp);
    return;
  end
  raise(port, ERR_MALFORMED);
endfunction

// pieces at a root port egress, where only a write whose payload is above the mps is cut
function bit piece_end_ok(longint unsigned start, longint unsigned finish, longint unsigned limit,
                          int mps, int payload);
  longint unsigned boundary = (start / longint'(mps) + 1) * longint'(mps);
  if (payload <= mps) return finish == limit;
  return finish == (limit < boundary ? limit : boundary);
endfunction

function bit write_piece(wk_exp entry, wk_tlp tlp, int port, bit report);
  longint unsigned first_dw = tlp.address() >> 2;
  int dwords = tlp.length_dw();
  int index = int'(first_dw - (entry.tlp.address() >> 2));
  bit cut_ok;
  logic [3:0] first_be;
  logic [3:0] last_be;
  if (tlp.kind() != KIND_MWR || first_dw != entry.next_dw) return 1'b0;
  if (tlp.req_id() != entry.tlp.req_id() || tlp.tag() != entry.tlp.tag()) return 1'b0;
  if (first_dw + longint'(dwords) > entry.end_dw) return 1'b0;
  if (!report) return 1'b1;
  cut_ok = piece_end_ok(4 * first_dw, 4 * (first_dw + longint'(dwords)), 4 * entry.end_dw,
                        port_mps(port), 4 * entry.tlp.length_dw());
  if (!cut_ok && mps_unsettled[port])
    cut_ok = piece_end_ok(
        4 * first_dw,
        4 * (first_dw + longint'(dwords)),
        4 * entry.end_dw,
        mps_previous[port],
        4 * entry.tlp.length_dw()
    );
  if (!cut_ok)
    error($sformatf(
          "port %0d: %s cut wrongly from %s (mps %0d)",
          port,
          tlp.sprint(),
          entry.sprint(),
          port_mps(
              port
          )
          ));
  first_be = entry.be[index];
  last_be  = dwords == 1 ? 4'h0 : entry.be[index+dwords-1];
  if (tlp.first_be() != first_be || tlp.last_be() != last_be)
    error($sformatf(
          "port %0d: %s, expected byte enables %h/%h", port, tlp.sprint(), first_be, last_be));
  if (tlp.ro() != entry.tlp.ro() || tlp.ido() != entry.tlp.ido() || tlp.tc() != entry.tlp.tc() ||
          tlp.ep() != entry.tlp.ep() || tlp.b[0][5] != entry.tlp.b[0][5])
    error($sformatf("port %0d: %s, attributes differ from %s", port, tlp.sprint(), entry.sprint()));
  for (int i = 0; i < 4 * dwords; i++)
  if (entry.be[index+i/4][i%4] && tlp.data(i) != entry.bytes[4*index+i])
    error($sformatf(
          "port %0d: %s byte %0d is %h, expected %h",
          port,
          tlp.sprint(),
          i,
          tlp.data(
              i
          ),
          entry.bytes[4*index+i]
          ));
  entry.next_dw = first_dw + longint'(dwords);
  return 1'b1;
endfunction

function bit completion_piece(wk_exp entry, wk_tlp tlp, int port, bit report);
  longint unsigned finish;
  int dwords;
  bit from_axi = entry.axi != null;
  logic [15:0] requester = from_axi ? entry.request.req_id() : entry.tlp.cpl_req_id();
  logic [7:0] tag = from_axi ? entry.request.tag() : entry.tlp.cpl_tag();
  logic [15:0] completer = from_axi ? 16'h0000 : entry.tlp.cpl_id();
  logic [2:0] status = entry.status;
  if (tlp.kind() != KIND_CPL || tlp.cpl_req_id() != requester || tlp.cpl_tag() != tag) return 1'b0;
  if (tlp.cpl_id() != completer || tlp.lower_addr() != entry.next_byte[6:0]) return 1'b0;
  if (!report) return 1'b1;
  finish = cpl_piece_end(entry.next_byte, entry.data_end, port_mps(port), port_rcb(port));
  if (mps_unsettled[port] && finish != cpl_piece_end(
          entry.next_byte, entry.data_end, mps_previous[port], port_rcb(port)
      ) && tlp.has_data() &&
          ((entry.next_byte & ~longint'(3)) + 4 * longint'(tlp.length_dw())) == cpl_piece_end(
          entry.next_byte, entry.data_end, mps_previous[port], port_rcb(port)
      ))
    finish = cpl_piece_end(entry.next_byte, entry.data_end, mps_previous[port], port_rcb(port));

  // completions formed from axi read data fail from the first beat in error
  if (from_axi) begin
    for (longint unsigned a = entry.next_byte; a < finish; a++) begin
      int beat = int'((a >> 4) - (entry.axi_base >> 4));
      if (beat >= entry.axi.beat_cycle.size()) begin
        error($sformatf("port %0d: %s sent before its axi data arrived", port, tlp.sprint()));
        break;
      end
      if (entry.axi.resp[beat] != 2'b00) begin
        status = entry.axi.resp[beat] == 2'b11 ? CPL_UR : CPL_CA;
        break;
      end
    end
    if (status == CPL_CA) raise(port, ERR_COMPLETER_ABORT);
  end
  if (tlp.status() != status || tlp.byte_count() != entry.bc_left)
    error($sformatf(
          "port %0d: %s, expected status %0d byte count %0d",
          port,
          tlp.sprint(),
          status,
          entry.bc_left
          ));
  if (tlp.ro() != entry.ro || tlp.ido() != entry.ido)
    error($sformatf("port %0d: %s, expected ro %0d ido %0d", port, tlp.sprint(), entry.ro, entry.ido
          ));
  if (status != CPL_SC) begin
    if (tlp.has_data()) error($sformatf("port %0d: %s carries data", port, tlp.sprint()));
    entry.next_byte = entry.data_end;
    return 1'b1;
  end
  if (from_axi && tlp.ep()) begin
    if (!entry.may_poison) error($sformatf("port %0d: %s arrived poisoned", port, tlp.sprint()));
    entry.poisoned++;
    poisoned_completions++;
  end
  dwords = int'((finish - (entry.next_byte & ~longint'(3)) + 3) / 4);
  if (!tlp.has_data() || tlp.length_dw() != dwords)
    error($sformatf(
          "port %0d: %s, expected %0d dwords up to %h (mps %0d rcb %0d)",
          port,
          tlp.sprint(),
          dwords,
          finish,
          port_mps(
              port
          ),
          port_rcb(
              port
          )
          ));
  else if (!entry.zero_length && !(from_axi && tlp.ep()))
    for (longint unsigned a = entry.next_byte; a < finish; a++) begin
      int offset = int'(a - (entry.next_byte & ~longint'(3)));
      byte unsigned expected;
      if (from_axi) begin
        int beat = int'((a >> 4) - (entry.axi_base >> 4));
        if (beat >= entry.axi.data.size()) break;
        expected = entry.axi.data[beat][8*int'(a&15)+:8];
      end else begin
        longint unsigned base = longint'(entry.tlp.lower_addr());
        int index = int'(a - base);
        expected = entry.bytes[index];
      end
      if (tlp.data(offset) != expected) begin
        error($sformatf(
              "port %0d: %s byte at %h is %h, expected %h",
              port,
              tlp.sprint(),
              a,
              tlp.data(
                  offset
              ),
              expected
              ));
        break;
      end
    end
  entry.bc_left -= int'(finish - entry.next_byte);
  entry.next_byte = finish;
  return 1'b1;
endfunction

// requests match on the whole header, tag aside for host requests, and on the enabled bytes
function bit request_matches(wk_exp entry, wk_tlp tlp);
  wk_tlp want = entry.tlp;
  int header = want.hdr_bytes();
  if (tlp.b.size() != want.b.size()) return 1'b0;
  for (int i = 0; i < header; i++) begin
    if (entry.any_tag && i == 6) continue;
    if (tlp.b[i] != want.b[i]) return 1'b0;
  end
  for (int i = header; i < want.b.size(); i++) begin
    int offset = i - header;
    logic [3:0] be = offset < 4 ? want.first_be() :
            offset >= 4 * (want.length_dw() - 1) ? want.last_be() : 4'hF;
    if (be[offset%4] && tlp.b[i] != want.b[i]) return 1'b0;
  end
  return 1'b1;
endfunction

// A ur completion for a peer request that the block answered itself. It has IDO only when the
// request had it and IDO Completion Enable of the port it leaves is set.
function void check_answer(int port, wk_tlp tlp, int byte_count, logic [6:0] lower_addr, bit ro,
                           bit ido);
  bit ido_expected = ido && ido_completion(port);
  if (tlp.byte_count() != byte_count || tlp.lower_addr() != lower_addr || tlp.has_data() ||
          tlp.ro() != ro || tlp.tc() != 3'd0 || tlp.ido() != ido_expected)
    error($sformatf(
          "port %0d: %s, expected byte count %0d lower address %h ro %0d ido %0d and no data",
          port,
          tlp.sprint(),
          byte_count,
          lower_addr,
          ro,
          ido_expected
          ));
endfunction

function bit stranded_answer(int port, wk_tlp tlp);
  if (tlp.status() != CPL_UR) return 1'b0;
  for (int target = 0; target < NUM_ROOT_PORTS; target++) begin
    if (tlp.cpl_id() != port_id(target)) continue;

    // still queued toward the target: turned into a ur in the flush
    foreach (pairs[port][target][k]) begin
      wk_exp entry = pairs[port][target][k];
      if (entry.done || entry.dropped || entry.cls != CLS_NP || !entry.may_drop) continue;
      if (entry.tlp.req_id() != tlp.cpl_req_id() || entry.tlp.tag() != tlp.cpl_tag()) continue;
      if (entry.kind == KIND_MRD)
        check_answer(port, tlp, entry.tlp.request_bytes() == 0 ? 1 : entry.tlp.request_bytes(),
                     7'(entry.tlp.address() + 64'(entry.tlp.first_byte_offset())), entry.tlp.ro(),
                     entry.tlp.ido());
      else check_answer(port, tlp, 4, 7'h0, entry.tlp.ro(), entry.tlp.ido());
      entry.dropped = 1'b1;
      entry.ur_answered = 1'b1;
      entry.may_count_twice = 1'b1;
      answered_ur++;
      return 1'b1;
    end

    // already sent to the target: answered from its forwarded-request table, and a completion
    // that has not left by then must never leave
    foreach (forwarded[target][i]) begin
      wk_forwarded request = forwarded[target][i];
      if (request.requester_port != port || request.req_id != tlp.cpl_req_id() ||
          request.tag != tlp.cpl_tag())
        continue;
      check_answer(port, tlp, request.bytes_left, 7'(request.next_byte), request.ro,
                   request.request != null && request.request.tlp.ido());
      foreach (request.completions[k])
      if (!request.completions[k].done) begin
        request.completions[k].dropped  = 1'b1;
        request.completions[k].may_drop = 1'b1;
      end
      forwarded[target].delete(i);
      table_answers[target]++;
      answered_ur++;
      return 1'b1;
    end

    // the requester's port was reset after it sent the request, so the entry goes unanswered
    foreach (silenced[target][i]) begin
      wk_forwarded request = silenced[target][i];
      if (request.requester_port != port || request.req_id != tlp.cpl_req_id() ||
          request.tag != tlp.cpl_tag())
        continue;
      error($sformatf(
            "port %0d: %s answers a request sent before port %0d was reset", port, tlp.sprint(), port
            ));
      silenced[target].delete(i);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function void egress(int port, wk_tlp tlp);
  wk_exp found = null;
  replay[port].accepted++;
  for (int src = 0; src < NUM_PORTS && found == null; src++) begin
    foreach (pairs[src][port][k]) begin
      wk_exp entry = pairs[src][port][k];
      bit hit;
      if (entry.done || entry.dropped) continue;
      case (entry.kind)
        KIND_MWR: hit = write_piece(entry, tlp, port, 1'b0);
        KIND_CPL: hit = completion_piece(entry, tlp, port, 1'b0);
        default:  hit = request_matches(entry, tlp);
      endcase
      if (hit) begin
        found = entry;
        break;
      end
    end
  end
  if (found == null) begin
    if (tlp.kind() == KIND_CPL && stranded_answer(port, tlp)) return;
    error($sformatf("port %0d: %s matches nothing expected", port, tlp.sprint()));
    return;
  end
  check_order(found, tlp.seen);
  if (found.decided_blocked)
    error($sformatf(
          "port %0d: %s reached the port, its input took it while the port was blocked",
          port,
          tlp.sprint()
          ));

  // a late completion for a request sent before the requester's port was reset
  if (found.kind == KIND_CPL && found.forward != null && found.forward.requester_reset)
    stale_completions[port]++;
  case (found.kind)
    KIND_MWR: begin
      void'(write_piece(found, tlp, port, 1'b1));
      if (found.next_dw >= found.end_dw) retire(found, tlp.seen);
    end
    KIND_CPL: begin
      void'(completion_piece(found, tlp, port, 1'b1));
      if (found.next_byte >= found.data_end) begin
        retire(found, tlp.seen);
        completion_delivered(found);
      end
    end
    default: begin
      retire(found, tlp.seen);
      if (found.host != null && found.host.checked) begin
        if (strict_discard && tlp.seen > found.host.txn.t_resp + 64'(DEPARTURE_LATENCY))
          error($sformatf(
                "port %0d: %s left %0d cycles after its burst was answered",
                port,
                tlp.sprint(),
                tlp.seen - found.host.txn.t_resp
                ));
        found.host_discard = 1'b0;
      end
      if (found.host != null) begin
        foreach (found.host.requests[k])
        if (found.host.requests[k] == found) found.host.tags[k] = int'(tlp.tag());
        if (host_tags[tlp.tag()] != null && !host_tags[tlp.tag()].checked &&
                host_tags[tlp.tag()] != found.host)
          foreach (host_tags[tlp.tag()].tags[k])
          if (host_tags[tlp.tag()].tags[k] == int'(tlp.tag()) && !host_tags[tlp.tag()].ended[k])
            error($sformatf("port %0d: tag %h reused while outstanding", port, tlp.tag()));
        host_tags[tlp.tag()] = found.host;
      end else if (found.src < NUM_ROOT_PORTS && found.cls == CLS_NP) begin
        wk_forwarded entry = new();
        entry.requester_port = found.src;
        entry.target_port = port;
        entry.req_id = tlp.req_id();
        entry.tag = tlp.tag();
        entry.ro = tlp.ro();
        entry.bytes_left = tlp.kind() != KIND_MRD ? 4 :
            tlp.request_bytes() == 0 ? 1 : tlp.request_bytes();
        entry.next_byte = tlp.kind() != KIND_MRD ? 0 : tlp.address() + 64'(tlp.first_byte_offset());
        entry.request = found;
        entry.requester_reset = closure_from(found.src, found.t_in) != NEVER;
        forwarded[port].push_back(entry);
      end
    end
  endcase
endfunction

// a forwarded request whose table entry aged out, so that no completion answers it
function void entry_aged(int port, logic [15:0] req_id, logic [7:0] tag);
  foreach (forwarded[port][i])
  if (forwarded[port][i].req_id == req_id && forwarded[port][i].tag == tag) begin
    forwarded[port].delete(i);
    return;
  end
  error($sformatf("port %0d: aged entry %h tag %h was never forwarded", port, req_id, tag));
endfunction

// the oldest tlp of a pair not yet seen at the egress, which a test knows to be held at the head
// of the link when the port goes down, so it may count as a replay discard instead of its class
function void head_in_link(int src, int dst);
  foreach (pairs[src][dst][k])
  if (!pairs[src][dst][k].done && !pairs[src][dst][k].dropped) begin
    pairs[src][dst][k].ambiguous = 1'b1;
    return;
  end
endfunction

// a tlp whose transmission the link going down cut off, known by the header bytes that
// reached the partner
function bit cut_matches(wk_exp entry, wk_tlp cut, int port);
  wk_tlp want = entry.tlp;
  int known = cut.b.size();
  if (cut.kind() != entry.kind) return 1'b0;
  case (entry.kind)
    KIND_MWR: begin
      logic [63:0] next = 64'(entry.next_dw << 2);
      if (cut.req_id() != want.req_id() || cut.tag() != want.tag()) return 1'b0;
      if (!cut.b[0][5] || known >= 16) return cut.address() == next;
      return {cut.b[8], cut.b[9], cut.b[10], cut.b[11], cut.b[12], cut.b[13]} == next[63:16];
    end
    KIND_CPL: return completion_piece(entry, cut, port, 1'b0);
    default: begin
      for (int i = 0; i < want.hdr_bytes() && i < known; i++) begin
        if (entry.any_tag && i == 6) continue;
        if (cut.b[i] != want.b[i]) return 1'b0;
      end
      return 1'b1;
    end
  endcase
endfunction

// The cut tlp had its sequence number and was written into the replay buffer as it went, so its
// drop may be counted as a replay discard instead of in its class.
function void egress_cut(int port, wk_tlp cut);
  for (int src = 0; src < NUM_PORTS; src++)
  foreach (pairs[src][port][k]) begin
    wk_exp entry = pairs[src][port][k];
    if (entry.done || entry.dropped || !cut_matches(entry, cut, port)) continue;
    may_drop_until(entry, cycle + 64'(SETTLE_CYCLES));
    entry.ambiguous = 1'b1;
    note($sformatf("port %0d: link down cut off %s", port, entry.sprint()));
    return;
  end
  note($sformatf("port %0d: link down cut off %s, which nothing expects", port, cut.sprint()));
endfunction

// The entries of every table whose requester came in through a port that is reset or contained
// are marked. The answer step of a table frees its marked entries without a completion and counts
// each, unless a final completion still on its way frees one first. A table whose port is blocked
// already may have answered the entry with a ur before the mark, and that ur is then discarded
// toward the requester's blocked port.
function void silence_requests(int port);
  for (int target = 0; target < NUM_ROOT_PORTS; target++)
  for (int i = forwarded[target].size() - 1; i >= 0; i--) begin
    wk_forwarded request = forwarded[target][i];
    bit pending = 1'b0;
    if (request.requester_port == port) request.requester_reset = 1'b1;
    if (!request.requester_reset || (target != port && !port_blocked[target])) continue;
    foreach (request.completions[k])
    if (!request.completions[k].done && !request.completions[k].dropped) pending = 1'b1;
    if (pending) silent_maybe[target]++;
    else table_answers[target]++;
    if (target != port) answer_maybe_dropped[port]++;
    silenced[target].push_back(request);
    forwarded[target].delete(i);
  end
endfunction

// link down, hot reset, link disable or containment of a root port
function void port_down(int port);
  if (!port_blocked[port]) begin
    blocked_since[port] = cycle;
    closures[port].push_back(cycle);
    silence_requests(port);

    // what peers send toward the port from now on is decided against its return
    foreach (deciding[port][k]) deciding[port][k].deciding_port = -1;
    deciding[port].delete();
    returning[port] = 1'b1;
    return_link_seen_down[port] = 1'b0;
    return_low[port] = NEVER;
    return_high[port] = NEVER;
    return_fc_sent[port] = NEVER;
    for (int src = 0; src < NUM_ROOT_PORTS; src++)
    if (src != port)
      foreach (pairs[src][port][k])
      if (!pairs[src][port][k].done && !pairs[src][port][k].dropped)
        decide_on_return(pairs[src][port][k], port);
  end
  port_blocked[port] = 1'b1;
  port_blocked_ever[port] = 1'b1;
  for (int other = 0; other < NUM_PORTS; other++) begin
    foreach (pairs[port][other][k])
    blocked_by(pairs[port][other][k], port, cycle + 64'(SETTLE_CYCLES));
    foreach (pairs[other][port][k])
    blocked_by(pairs[other][port][k], port, cycle + 64'(SETTLE_CYCLES));
  end

  // A host request still in the host bridge when its port is blocked is dropped there without
  // a count. A burst takes its tag as its first request is loaded toward the host input, so only
  // the last burst that took a tag, or a fixed burst whose later requests wait for tags, can
  // still be there.
  foreach (pairs[HOST_PORT][port][k]) begin
    wk_exp entry = pairs[HOST_PORT][port][k];
    if (!entry.any_tag || entry.host == null) continue;
    if (entry.t_in >= last_tagged || entry.host.txn.burst == 2'd0) entry.ambiguous = 1'b1;
  end
  foreach (host_reqs[i]) if (host_reqs[i].port == port) host_reqs[i].blocked = 1'b1;
  intx_wires[port] = 4'h0;
  if (stale_axi_reads)
    foreach (pairs[HOST_PORT][port][k]) begin
      wk_exp entry = pairs[HOST_PORT][port][k];
      if (entry.done || entry.dropped || entry.axi == null || entry.axi.done) continue;
      if (entry.axi.beat_cycle.size() != 0) begin
        entry.ambiguous = 1'b1;
        continue;
      end
      entry.stale = 1'b1;
      entry.dropped = 1'b1;
      stale_reads[port]++;
      stale_beats[port] += entry.axi.len + 1;
    end
endfunction

// the flush of a port ends before its link returns, so what was held toward it then never leaves,
// except that a peer request stays open for the ur completion that answers it
function void flushed_toward(int port);
  for (int src = 0; src < NUM_PORTS; src++)
  foreach (pairs[src][port][k]) begin
    wk_exp entry = pairs[src][port][k];
    if (!entry.may_drop || entry.done || entry.deciding_port == port) continue;
    if (src < NUM_ROOT_PORTS && entry.cls == CLS_NP) continue;
    entry.dropped = 1'b1;
  end
endfunction

function void lost_in_link(int port, wk_tlp tlp);
  for (int other = 0; other < NUM_PORTS; other++)
  foreach (pairs[port][other][k])
  if (pairs[port][other][k].tlp == tlp) begin
    may_drop_until(pairs[port][other][k], cycle + 64'(SETTLE_CYCLES));
    pairs[port][other][k].ambiguous = 1'b1;
  end
endfunction

function void take_link_log();
  while (link_log.size() != 0) begin
    wk_link_event item = link_log.pop_front();
    case (item.kind)
      EV_INGRESS: ingress(item.port, item.tlp);
      EV_EGRESS: egress(item.port, item.tlp);
      EV_LINK_DOWN: begin
        if (!link_disable[item.port] && !unsettled(item.port)) raise(item.port, ERR_SURPRISE_DOWN);
        port_down(item.port);
      end
      EV_LINK_UP: begin
        flushed_toward(item.port);
        port_blocked[item.port]  = 1'b0;
        settled_after[item.port] = cycle + 64;
      end
      EV_INGRESS_LOST: lost_in_link(item.port, item.tlp);
      EV_EGRESS_CUT: egress_cut(item.port, item.tlp);
      default: ;
    endcase
  end
endfunction

// replay discards

function bit traffic_held(int port);
  for (int src = 0; src < NUM_PORTS; src++)
  foreach (pairs[src][port][k])
  if (!pairs[src][port][k].done && !pairs[src][port][k].dropped) return 1'b1;
  return 1'b0;
endfunction

// one cycle of the link boundary of a root port, with the values the block samples at the next
// rising edge: the transmit handshake, and an ack or nak that passes its crc
function void watch_link(int port, bit up, bit disabled, bit tx_taken, bit tx_sop, bit tx_eop,
                         bit tx_tlp, logic [15:0] tx_head, bit tx_nullify, bit rx_dllp,
                         int rx_nbytes, logic [47:0] rx_head);
  wk_replay_watch watch = replay[port];
  bit active = up && !disabled;
  if (tx_taken)
    watch.tx_beat(tx_sop, tx_eop, tx_tlp, {tx_head[3:0], tx_head[15:8]}, tx_nullify, cycle);
  if (rx_dllp && rx_nbytes == 6) begin
    bytes_t bytes;
    for (int k = 0; k < 6; k++) bytes.push_back(rx_head[8*k+:8]);
    if ({bytes[5], bytes[4]} == crc16(bytes, 4) && (bytes[0] == DLLP_ACK || bytes[0] == DLLP_NAK))
      watch.acknowledge({bytes[2][3:0], bytes[3]});
  end
  if (link_active[port] && !active) watch.enter_inactive(cycle, traffic_held(port));
  link_active[port] = active;
  watch.tick(active, cycle);
  if (watch.closing && cycle >= watch.entered + wk_replay_watch::SETTLE_CYCLES) begin
    watch.close(cycle);
    replay_maybe[port] += watch.high[$];
    note($sformatf("port %0d: %0d to %0d replay discards at the entry to DL_Inactive at %0d (%s)",
                   port, watch.low[$], watch.high[$], watch.entry_cycle[$], watch.detail));
  end
endfunction

// A read of DISCARD_REPLAY between cycles first and last holds the replay discards of every
// entry to DL_Inactive up to the last cycle, and at least those of the entries it reaches
// REPLAY_COUNT_CYCLES after, when the count is final. Unaccepted is the most tlps of those
// entries that the class counters may miss.
function void replay_bounds(int port, longint unsigned first, longint unsigned last, output int low,
                            output int high, output int unaccepted);
  wk_replay_watch watch = replay[port];
  low = 0;
  high = 0;
  unaccepted = 0;
  foreach (watch.entry_cycle[i]) begin
    if (watch.entry_cycle[i] + REPLAY_COUNT_CYCLES <= first) low += watch.low[i];
    if (watch.entry_cycle[i] <= last) begin
      high += watch.high[i];
      unaccepted += watch.unaccepted[i];
    end
  end
endfunction
