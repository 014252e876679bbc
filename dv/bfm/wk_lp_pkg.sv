package wk_lp_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;

  typedef struct {
    bytes_t bytes;
    bit     dllp;
    bit     nullified;
    bit     cut;
    wk_tlp  tlp;
  } packet_t;

  // knobs, queues and counts of one link partner (physical and data link layer)
  class wk_lp_port;
    int port;

    // physical layer
    bit train;
    int train_cycles;
    wk_rate_e rate;
    wk_width_e width;
    bit retrain_request;
    bit phy_up;
    bit dl_active;
    int link_downs;
    int retrains;
    packet_t to_block[$];

    // the most link data, in thousandths of a byte, held behind the receive
    // stream, and the times the hold would have passed its bound
    int rx_hold_peak;
    int rx_overflows;
    int rx_lost_tlps;
    int rx_lost_dllps;
    packet_t from_block[$];
    bit tx_busy;

    // a tlp from the block is part way across the link
    bit egress_open;

    // no new packet is taken from the block while set, a packet already begun still ends
    bit hold_tx;

    // credits the partner advertises, 0 for infinite
    int adv_hdr[3];
    int adv_data[3];
    bit hold_updates[3];
    int update_period;

    // acknowledgement policy toward the block
    int ack_delay;
    bit hold_acks;

    // faults, counts of packets to damage and percentages of all packets, 0 for none
    int corrupt_tx;
    int nullify_tx;
    int corrupt_rx;
    int drop_dllp_pct;
    int dup_dllp_pct;
    int bad_dllp_crc;
    int nak_storm;
    int corrupt_tx_pct;
    int nullify_tx_pct;
    int bad_dllp_pct;

    // count of tlps whose first copy ends without an end beat, closed by the next packet
    int cut_tx;

    // replay timer of the partner, in cycles
    int replay_timeout;

    // InitFC DLLPs withheld while set, so the block's own InitFC resends show
    bit hold_init;

    // the block's credit limits and what the partner has used of them, per class
    int block_limit_hdr[3];
    int block_limit_data[3];
    int block_used_hdr[3];
    int block_used_data[3];

    // tlps between the endpoint and the data link layer
    wk_tlp tx_q[$];
    wk_tlp rx_q[$];

    // counts
    int tlps_sent;
    int tlps_replayed;
    int tlps_received;
    int duplicates_received;
    int naks_received;
    int naks_sent;
    int acks_received;
    int nullified_received;
    int abandoned_received;
    int updates_received;
    int final_cpls_sent;
    longint unsigned tx_bytes;
    longint unsigned tx_credit_cycles;

    // first cycle of the last received and transmitted beat, for latency
    longint unsigned last_rx_eop_cycle;
    longint unsigned first_tx_sop_cycle;

    function new(int port_number);
      port = port_number;
      train = 1'b1;
      train_cycles = 40;
      rate = RATE_GEN3;
      width = WIDTH_X4;
      update_period = 64;
      ack_delay = 32;
      replay_timeout = 4000;
      foreach (adv_hdr[i]) begin
        adv_hdr[i] = 64;
        adv_data[i] = 512;
        hold_updates[i] = 1'b0;
      end
    endfunction

    function void clear_queues();
      to_block.delete();
      from_block.delete();
      tx_busy = 1'b0;
    endfunction
  endclass

  wk_lp_port lp[NUM_ROOT_PORTS];

  // a request the endpoint has sent and the completions it got back
  class wk_ep_req;
    wk_tlp tlp;
    int bytes_expected;
    int bytes_received;
    logic [63:0] addr;
    byte unsigned data[$];
    logic [2:0] status;
    int completions;
    bit done;
    bit failed;
    longint unsigned t_done;
  endclass

  // endpoint: one function with two memory bars, answering from its own memory
  class wk_ep;
    int port;
    logic [7:0] bus;
    logic [31:0] cfg[64];
    logic [31:0] bar0_mask;
    logic [63:0] bar2_mask;
    byte unsigned mem[longint unsigned];
    wk_ep_req outstanding[256];
    int next_tag;
    wk_tlp issue_q[$];

    // behaviour
    int cpl_delay;
    bit drop_requests;
    int late_cpl;
    wk_tlp late_q[$];
    longint unsigned late_cycle[$];

    // every tlp the device sends carries a digest
    bit digest;

    // what the endpoint has received, for the tests
    wk_tlp received[$];
    int writes_received;
    int reads_answered;
    int unexpected_cpl;
    int ur_received;
    int requests_lost;
    int tlps_lost;
    int peer_reads_taken;

    // Requests that a link down ended, by tag. A device of a switch behind a reset port may
    // still get a completion for one of them, which it takes as a stale completion. Their tags
    // are not used again until such a final completion arrives, so a stale completion never
    // meets a new request.
    wk_ep_req lost[256];
    int stale_cpl;

    function new(int port_number);
      port = port_number;
      bar0_mask = 32'hFFFF_0000;
      bar2_mask = 64'hFFFF_FFFF_FFF0_0000;
      reset();
    endfunction

    function void reset();
      foreach (cfg[i]) cfg[i] = 32'h0;
      cfg[0] = {16'h0100 + 16'(port), 16'h1AB4};
      cfg[1] = 32'h0010_0000;
      cfg[2] = 32'h1180_0001;
      cfg[4] = 32'h0000_0000;
      cfg[6] = 32'h0000_000C;
      cfg[11] = {16'h0001 + 16'(port), 16'h1AB4};
      cfg[13] = 32'h0000_0040;
      cfg[16] = 32'h0002_0010;
      cfg[17] = 32'h0000_8022;
      cfg[18] = 32'h0000_2810;
      bus = 8'h00;
      next_tag = 0;
      foreach (outstanding[i]) outstanding[i] = null;
      foreach (lost[i]) lost[i] = null;
      stale_cpl = 0;
      issue_q.delete();
      late_q.delete();
      late_cycle.delete();
    endfunction

    function logic [15:0] id();
      return {bus, 8'h00};
    endfunction

    function int mps();
      return 128 << (cfg[18][7:5] > 3'd2 ? 2 : int'(cfg[18][7:5]));
    endfunction

    function logic [63:0] bar0();
      return {32'h0, cfg[4] & bar0_mask};
    endfunction

    function logic [63:0] bar2();
      return {cfg[7], cfg[6]} & bar2_mask;
    endfunction

    function bit in_bar(logic [63:0] addr);
      if ((addr & ~{32'h0, ~bar0_mask}) == bar0() && bar0() != 0) return 1'b1;
      if ((addr & bar2_mask) == bar2() && bar2() != 0) return 1'b1;
      return 1'b0;
    endfunction

    function byte unsigned peek(longint unsigned addr);
      if (mem.exists(addr)) return mem[addr];
      return fill_pattern(port, addr);
    endfunction

    function void poke(longint unsigned addr, byte unsigned value);
      mem[addr] = value;
    endfunction

    function int alloc_tag();
      for (int i = 0; i < 256; i++) begin
        int tag = (next_tag + i) % 256;
        if (outstanding[tag] == null && lost[tag] == null) begin
          next_tag = (tag + 1) % 256;
          return tag;
        end
      end
      return -1;
    endfunction

    // requests issued by the tests, queued toward the link in order
    // writes are cut at the payload size and at 4 KB, as a device must
    function void mem_write(logic [63:0] addr, bytes_t payload, bit ro = 1'b0, bit ido = 1'b0);
      int done = 0;
      while (done < payload.size() || (payload.size() == 0 && done == 0)) begin
        logic [63:0] start = addr + 64'(done);
        int room = 4096 - int'(start[11:0]);
        int count = payload.size() - done;
        bytes_t piece;
        if (count > mps()) count = mps();
        if (count > room) count = room;
        for (int i = 0; i < count; i++) piece.push_back(payload[done+i]);
        issue_q.push_back(with_digest(wk_tb_pkg::mem_write(start, piece, id(), 8'h00, ro, ido)));
        done += count;
        if (count == 0) break;
      end
    endfunction

    function wk_ep_req mem_read(logic [63:0] addr, int count, bit ro = 1'b0, bit ido = 1'b0);
      wk_ep_req req;
      int tag = alloc_tag();
      if (count > 0 && (addr[11:0] + 12'(count - 1)) < addr[11:0])
        error($sformatf("endpoint %0d read of %0d bytes at %h crosses 4 KB", port, count, addr));
      if (tag < 0) begin
        error($sformatf("endpoint %0d has no free tag", port));
        return null;
      end
      req = new();
      req.tlp = with_digest(wk_tb_pkg::mem_read(addr, count, id(), 8'(tag), ro, ido));
      req.addr = addr;
      req.bytes_expected = count == 0 ? 1 : count;
      outstanding[tag] = req;
      issue_q.push_back(req.tlp);
      return req;
    endfunction

    // TD set and an ECRC after the payload, which the block carries without checking
    function wk_tlp with_digest(wk_tlp tlp);
      bytes_t bytes;
      logic [31:0] ecrc;
      if (!digest) return tlp;
      tlp.b[2][7] = 1'b1;
      bytes = tlp.b;
      ecrc = crc32(bytes, 0, bytes.size());
      for (int i = 0; i < 4; i++) tlp.b.push_back(ecrc[8*i+:8]);
      return tlp;
    endfunction

    function void send_message(logic [7:0] code, logic [2:0] route, logic [15:0] dest);
      issue_q.push_back(wk_tb_pkg::message(code, route, id(), dest));
    endfunction

    function void send_raw(wk_tlp tlp);
      issue_q.push_back(tlp);
    endfunction

    function void link_lost();
      foreach (outstanding[i]) begin
        if (outstanding[i] == null) continue;
        outstanding[i].done = 1'b1;
        outstanding[i].failed = 1'b1;
        outstanding[i].status = 3'b111;
        outstanding[i].t_done = cycle;
        lost[i] = outstanding[i];
        outstanding[i] = null;
        requests_lost++;
      end
      late_q.delete();
      late_cycle.delete();

      // Drop what a test queued in the cycle of the link down as well, because its requests are
      // already marked lost and would otherwise go out on the new link.
      tlps_lost += lp[port].tx_q.size() + issue_q.size();
      lp[port].tx_q.delete();
      issue_q.delete();
    endfunction

    // the device's own completion timeout ends a request that was never answered
    function void give_up(wk_ep_req req);
      int tag = int'(req.tlp.tag());
      if (outstanding[tag] != req) return;
      req.done = 1'b1;
      req.failed = 1'b1;
      req.status = 3'b111;
      req.t_done = cycle;
      outstanding[tag] = null;
    endfunction

    function int outstanding_count();
      int count = 0;
      foreach (outstanding[i]) if (outstanding[i] != null) count++;
      return count;
    endfunction
  endclass

  wk_ep ep[NUM_ROOT_PORTS];

  function automatic void create_link_models();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      lp[p] = new(p);
      ep[p] = new(p);
    end
  endfunction

endpackage
