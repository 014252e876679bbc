module wk_lp_endpoint
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
(
    input int   port,
    input logic clk,
    input logic rst_n
);

  /* verilator no_inline_module */

  localparam int RCB = 64;

  bit was_up;

  function automatic void queue_answer(wk_ep dev, wk_tlp tlp);
    void'(dev.with_digest(tlp));
    if (dev.late_cpl > 0) begin
      dev.late_q.push_back(tlp);
      dev.late_cycle.push_back(cycle + longint'(dev.late_cpl));
    end else if (dev.cpl_delay > 0) begin
      dev.late_q.push_back(tlp);
      dev.late_cycle.push_back(cycle + longint'(dev.cpl_delay));
    end else lp[port].tx_q.push_back(tlp);
  endfunction

  function automatic void answer_read(wk_ep dev, wk_tlp req);
    longint unsigned addr = req.address() + longint'(req.first_byte_offset());
    int total = req.request_bytes();
    longint unsigned last;
    bit zero_length = total == 0;
    if (zero_length) total = 1;
    last = addr + longint'(total);
    dev.reads_answered++;
    while (addr < last) begin
      longint unsigned piece_end = cpl_piece_end(addr, last, dev.mps(), RCB);
      longint unsigned start_dw = addr & ~longint'(3);
      longint unsigned end_dw = (piece_end + 3) & ~longint'(3);
      bytes_t payload;
      wk_tlp cpl;
      for (longint unsigned a = start_dw; a < end_dw; a++) payload.push_back(dev.peek(a));
      cpl = completion(
          dev.id(),
          CPL_SC,
          int'(last - addr),
          req.req_id(),
          req.tag(),
          addr[6:0],
          payload,
          req.ro(),
          req.ido()
      );
      queue_answer(dev, cpl);
      addr = piece_end;
    end
  endfunction

  function automatic void take_write(wk_ep dev, wk_tlp req);
    longint unsigned base = req.address();
    int dwords = req.length_dw();
    dev.writes_received++;
    if (!dev.in_bar(base)) return;
    for (int i = 0; i < 4 * dwords; i++) begin
      logic [3:0] be = i < 4 ? req.first_be() : (i >= 4 * (dwords - 1) ? req.last_be() : 4'hF);
      if (dwords == 1) be = req.first_be();
      if (be[i%4]) dev.poke(base + longint'(i), req.data(i));
    end
  endfunction

  function automatic logic [31:0] cfg_write_mask(wk_ep dev, int index);
    case (index)
      1: return 32'h0000_0006;
      4: return dev.bar0_mask;
      6: return dev.bar2_mask[31:0];
      7: return dev.bar2_mask[63:32];
      18: return 32'h0000_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic void answer_cfg(wk_ep dev, wk_tlp req);
    bytes_t payload;
    wk_tlp cpl;
    int index = req.cfg_offset() / 4;
    if (req.typ() != TYPE_CFG0 || req.cfg_dev() != 0 || req.cfg_fn() != 0) begin
      error($sformatf("endpoint %0d got %s, which the block answers itself", port, req.sprint()));
      cpl = completion(dev.id(), CPL_UR, 4, req.req_id(), req.tag(), 7'h0, payload, 1'b0, 1'b0);
      queue_answer(dev, cpl);
      return;
    end
    dev.bus = req.cfg_bus();
    if (req.kind() == KIND_CFG_WR) begin
      logic [31:0] mask = index < 64 ? cfg_write_mask(dev, index) : 32'h0;
      logic [31:0] value = {req.data(3), req.data(2), req.data(1), req.data(0)};
      for (int i = 0; i < 4; i++) if (!req.first_be() [i]) mask[8*i+:8] = 8'h00;
      if (index < 64) dev.cfg[index] = (dev.cfg[index] & ~mask) | (value & mask);
    end else begin
      logic [31:0] value = index < 64 ? dev.cfg[index] : 32'h0;
      for (int i = 0; i < 4; i++) payload.push_back(value[8*i+:8]);
    end
    cpl = completion(dev.id(), CPL_SC, 4, req.req_id(), req.tag(), 7'h0, payload, 1'b0, 1'b0);
    queue_answer(dev, cpl);
  endfunction

  // A real completion from a peer device for a request that a link down ended. The block's own
  // answers carry a completer ID on bus 0 and are never stale.
  function automatic bit take_stale(wk_ep dev, wk_tlp cpl);
    wk_ep_req req = dev.lost[cpl.cpl_tag()];
    if (req == null || cpl.cpl_req_id() != req.tlp.req_id() || cpl.cpl_id() [15:8] == 8'h00)
      return 1'b0;
    dev.stale_cpl++;
    note($sformatf("endpoint %0d: stale %s", port, cpl.sprint()));
    if (cpl.final_completion() || !cpl.has_data()) dev.lost[cpl.cpl_tag()] = null;
    return 1'b1;
  endfunction

  function automatic void take_completion(wk_ep dev, wk_tlp cpl);
    wk_ep_req req = dev.outstanding[cpl.cpl_tag()];
    int offset;
    int count;
    if (req == null || cpl.cpl_req_id() != dev.id()) begin
      if (take_stale(dev, cpl)) return;
      dev.unexpected_cpl++;
      note($sformatf("endpoint %0d: unexpected %s", port, cpl.sprint()));
      return;
    end
    req.completions++;
    if (cpl.status() != CPL_SC) begin
      if (cpl.status() == CPL_UR) dev.ur_received++;
      req.status = cpl.status();
      req.failed = 1'b1;
      req.done = 1'b1;
      req.t_done = cycle;
      dev.outstanding[cpl.cpl_tag()] = null;
      return;
    end
    if (cpl.byte_count() != req.bytes_expected - req.bytes_received)
      error($sformatf(
            "endpoint %0d: %s, expected byte count %0d",
            port,
            cpl.sprint(),
            req.bytes_expected - req.bytes_received
            ));
    if (cpl.lower_addr() != 7'(req.addr + 64'(req.bytes_received)))
      error($sformatf(
            "endpoint %0d: %s, expected lower address %h",
            port,
            cpl.sprint(),
            7'(req.addr + 64'(req.bytes_received))
            ));
    offset = int'(cpl.lower_addr()) & 3;
    count  = cpl.payload_bytes() - offset;
    if (count > cpl.byte_count()) count = cpl.byte_count();
    for (int i = 0; i < count; i++) req.data.push_back(cpl.data(offset + i));
    req.bytes_received += count;
    if (req.bytes_received >= req.bytes_expected) begin
      req.status = CPL_SC;
      req.done = 1'b1;
      req.t_done = cycle;
      dev.outstanding[cpl.cpl_tag()] = null;
    end
  endfunction

  always @(posedge clk) begin
    wk_ep dev;
    wk_lp_port port_state;
    dev = ep[port];
    port_state = lp[port];

    // a link down loses the requests in flight and every tlp not yet given to the link
    if (was_up && !port_state.phy_up) dev.link_lost();
    was_up <= port_state.phy_up;

    if (rst_n) begin
      while (dev.late_q.size() != 0 && dev.late_cycle[0] <= cycle) begin
        port_state.tx_q.push_back(dev.late_q.pop_front());
        void'(dev.late_cycle.pop_front());
      end

      while (port_state.rx_q.size() != 0) begin
        wk_tlp tlp;
        tlp = port_state.rx_q.pop_front();
        dev.received.push_back(tlp);
        case (tlp.kind())
          KIND_MWR: take_write(dev, tlp);
          KIND_MRD: begin
            if (tlp.req_id() != 16'h0000) dev.peer_reads_taken++;
            if (dev.drop_requests);
            else if (dev.in_bar(tlp.address())) answer_read(dev, tlp);
            else begin
              bytes_t none;
              queue_answer(dev, completion(
                           dev.id(),
                           CPL_UR,
                           tlp.request_bytes(),
                           tlp.req_id(),
                           tlp.tag(),
                           tlp.address() [6:0],
                           none,
                           1'b0,
                           1'b0
                           ));
            end
          end
          KIND_CFG_RD, KIND_CFG_WR: if (!dev.drop_requests) answer_cfg(dev, tlp);
          KIND_CPL: take_completion(dev, tlp);
          default: ;
        endcase
      end

      while (dev.issue_q.size() != 0) port_state.tx_q.push_back(dev.issue_q.pop_front());
    end
  end

endmodule
