package wk_rc_split_case_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_corner_pkg::*;
  import wk_rc_link_case_pkg::*;

  // writes per stream, and the ingress and egress ports of every stream
  localparam int STREAM_WRITES = 30;
  localparam int SOURCE_PORT = 7;
  localparam int TARGET_PORT = 2;
  localparam int TARGET_MPS = 128;

  // gen3 x4 link rate in thousandths of a byte per core cycle
  localparam int LINK_MILLIBYTES = 10256;

  // link bytes of a tlp beyond its header and payload: token, sequence number and lcrc
  localparam int LINK_OVERHEAD = 8;

  // A stream counts as back to back when it arrives within 2% over its link time, which leaves
  // room for the DLLPs that the partner still sends.
  localparam int RATE_SLACK_PERCENT = 102;

  typedef struct {
    logic [63:0] addr;
    int dwords;
    logic [3:0] first_be;
    logic [3:0] last_be;
  } piece_t;

  // streams of writes that are split at the egress, sent at the full rate of the ingress link
  class wk_rc_split_case extends wk_rc_link_case;

    // pieces of a write toward a port at the given mps, by the splitting rule
    static function void expected_pieces(logic [63:0] addr, int count, int mps,
                                         ref piece_t pieces[$]);
      int dwords;
      logic [3:0] first_be;
      logic [3:0] last_be;
      longint unsigned first;
      longint unsigned finish;
      longint unsigned start;
      byte_span(addr, count, dwords, first_be, last_be);
      first  = addr & ~64'h3;
      finish = first + 4 * longint'(dwords);
      start  = first;
      pieces.delete();
      while (start < finish) begin
        piece_t piece;
        longint unsigned stop = (start / longint'(mps) + 1) * longint'(mps);
        if (stop > finish) stop = finish;
        piece.addr = start;
        piece.dwords = int'((stop - start) / 4);
        piece.first_be = start == first ? first_be : 4'hF;
        piece.last_be = stop == finish ? last_be : 4'hF;
        if (piece.dwords == 1) begin
          if (start != first) piece.first_be = piece.last_be;
          piece.last_be = 4'h0;
        end
        pieces.push_back(piece);
        start = stop;
      end
    endfunction

    static function string piece_text(const ref piece_t pieces[$]);
      string text = "";
      foreach (pieces[i])
        text = {
          text,
          $sformatf(
              " %0d@%h be %h/%h", 4 * pieces[i].dwords, pieces[i].addr, pieces[i].first_be,
              pieces[i].last_be
          )
        };
      return text;
    endfunction

    static function string tlp_text(const ref wk_tlp tlps[$]);
      string text = "";
      foreach (tlps[i])
        text = {
          text,
          $sformatf(
              " %0d@%h be %h/%h", 4 * tlps[i].length_dw(), tlps[i].address(), tlps[i].first_be(),
              tlps[i].last_be()
          )
        };
      return text;
    endfunction

    // the pieces of one write at the target, their header fields and payload, and its bytes
    static function bit check_write(string what, int mark, wk_tlp sent, const ref bytes_t data,
                                    input int index, input int worked[]);
      piece_t want[$];
      wk_tlp seen[$];
      logic [63:0] addr = sent.address() + 64'(sent.first_byte_offset());
      bit wrong = 1'b0;
      expected_pieces(addr, data.size(), TARGET_MPS, want);
      if (want.size() != worked.size()) wrong = 1'b1;
      else foreach (want[i]) if (4 * want[i].dwords != worked[i]) wrong = 1'b1;
      if (wrong) begin
        error($sformatf("bench: splitting rule gives%s for the %0d-byte write at %h, worked %p",
                        piece_text(want), data.size(), addr, worked));
        return 1'b0;
      end

      pieces_in(TARGET_PORT, mark, addr, data.size(), seen);
      if (seen.size() != want.size()) wrong = 1'b1;
      else
        foreach (want[i])
          if (seen[i].address() != want[i].addr || seen[i].length_dw() != want[i].dwords ||
              seen[i].first_be() != want[i].first_be || seen[i].last_be() != want[i].last_be ||
              seen[i].hdr_bytes() != sent.hdr_bytes() || seen[i].req_id() != sent.req_id() ||
              seen[i].tag() != sent.tag() || seen[i].ep() || seen[i].td())
            wrong = 1'b1;
      if (wrong) begin
        error($sformatf(
              "%s: write %0d (%0d bytes at %h) reached port %0d as%s, expected%s",
              what,
              index,
              data.size(),
              addr,
              TARGET_PORT,
              seen.size() == 0 ? " nothing" : tlp_text(seen),
              piece_text(want)
              ));
        return 1'b0;
      end

      foreach (seen[i])
        for (int k = 0; k < 4 * seen[i].length_dw(); k++) begin
          int offset = int'(seen[i].address() - addr) + k;
          if (offset < 0 || offset >= data.size()) continue;
          if (seen[i].data(k) != data[offset]) begin
            error($sformatf(
                  "%s: write %0d piece at %h carries %h in byte %0d, expected %h",
                  what,
                  index,
                  seen[i].address(),
                  seen[i].data(k),
                  k,
                  data[offset]
                  ));
            return 1'b0;
          end
        end
      foreach (data[i])
        if (ep[TARGET_PORT].peek(addr + 64'(i)) != data[i]) begin
          error($sformatf(
                "%s: write %0d left device memory at %h holding %h, expected %h",
                what,
                index,
                addr + 64'(i),
                ep[TARGET_PORT].peek(addr + 64'(i)),
                data[i]
                ));
          return 1'b0;
        end
      return 1'b1;
    endfunction

    // no error logged and nothing discarded at the port since the block reset
    static task check_port_clean(int port, string what);
      logic [31:0] value;
      string counters[6] = '{
          "DISCARD_POSTED",
          "DISCARD_NONPOSTED",
          "DISCARD_COMPLETION",
          "DISCARD_REPLAY",
          "DISCARD_UNCORRECTABLE",
          "MSG_DROPPED"
      };
      read_port_reg(port, 'h108, value);
      if (value != 32'h0) error($sformatf("port %0d ERR_STATUS %h after %s", port, value, what));
      read_port_reg(port, 'h120, value);
      if (value[31]) error($sformatf("port %0d HDR_LOG_STATUS %h after %s", port, value, what));
      foreach (counters[i]) begin
        read_port_reg(port, 'h134 + 4 * i, value);
        if (value != 32'h0)
          error($sformatf("port %0d %s is %0d after %s", port, counters[i], value, what));
      end
    endtask

    // every write of a stream once at port 2 in its pieces with its data, nothing else, and
    // everything in address order
    static function void check_stream_delivery(string what, int mark, wk_tlp sent[$], int count,
                                               int seed, int worked[]);
      int delivered = 0;
      int pieces = 0;
      logic [63:0] previous = '0;
      foreach (sent[k]) begin
        bytes_t data = pattern(count, seed + k);
        if (check_write(what, mark, sent[k], data, k, worked)) delivered++;
      end
      for (int i = mark; i < ep[TARGET_PORT].received.size(); i++) begin
        wk_tlp tlp = ep[TARGET_PORT].received[i];
        if (tlp.kind() != KIND_MWR) continue;
        if (pieces > 0 && tlp.address() <= previous)
          error($sformatf("%s: piece %s reached port %0d after the piece at %h", what, tlp.sprint(),
                          TARGET_PORT, previous));
        previous = tlp.address();
        pieces++;
      end
      if (pieces != sent.size() * worked.size())
        error($sformatf("%s: %0d pieces reached port %0d, expected %0d", what, pieces, TARGET_PORT,
                        sent.size() * worked.size()));
      if (delivered != sent.size())
        error($sformatf("%s: %0d of %0d writes arrived as their pieces", what, delivered,
                        sent.size()));
    endfunction

    // Thirty writes from port 7's device toward port 2's, at base + stride x k for k = 0 to 29,
    // queued at once so that the partner sends them back to back at the link rate.
    static task split_stream(logic [63:0] base, int stride, int count, int seed, int worked[]);
      wk_tlp sent[$];
      int mark = ep[TARGET_PORT].received.size();
      int link_bytes = 0;
      longint unsigned span;
      string what;
      for (int k = 0; k < STREAM_WRITES; k++) begin
        bytes_t data = pattern(count, seed + k);
        wk_tlp tlp = wk_tb_pkg::mem_write(base + 64'(stride * k), data, ep[SOURCE_PORT].id(),
                                          8'h00, 1'b0, 1'b0);
        ep[SOURCE_PORT].send_raw(tlp);
        sent.push_back(tlp);
        if (k > 0) link_bytes += tlp.b.size() + LINK_OVERHEAD;
      end
      what = $sformatf("%0d writes of %0d bytes at %h with a %0d-dword header from cycle %0d",
                       STREAM_WRITES, count, base, sent[0].hdr_bytes() / 4, cycle);
      wait_idle(20000);

      // the stimulus itself: every write left the partner, back to back
      foreach (sent[k])
        if (sent[k].rx_done == 0) begin
          error($sformatf("%s: write %0d was never presented to port %0d", what, k, SOURCE_PORT));
          return;
        end
      span = sent[STREAM_WRITES-1].rx_done - sent[0].rx_done;
      if (span * LINK_MILLIBYTES * 100 > longint'(link_bytes) * 1000 * RATE_SLACK_PERCENT)
        error($sformatf(
              "%s: the last %0d took %0d cycles on the link, above %0d%% of their %0d bytes at the gen3 x4 rate",
              what,
              STREAM_WRITES - 1,
              span,
              RATE_SLACK_PERCENT,
              link_bytes
              ));
      note($sformatf("%s: last beats over %0d cycles for %0d link bytes", what, span, link_bytes));

      check_stream_delivery(what, mark, sent, count, seed, worked);

      check_port_clean(SOURCE_PORT, what);
      check_port_clean(TARGET_PORT, what);
      check_credits_back(SOURCE_PORT, what);
    endtask

    // Streams of split writes from port 7 at MPS 512 to port 2 at MPS 128, every link at gen3
    // x4. A single stream runs with +split_stream=<index>.
    static task test_split_stream_link_rate();
      bit four_dw[6] = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
      int sizes[6] = '{136, 136, 140, 160, 140, 144};
      int offsets[6] = '{'h7C, 'h7C, 'h7C, 'h7C, 'h78, 'h74};
      int first_piece[6] = '{4, 4, 4, 4, 8, 12};
      int last_piece[6] = '{4, 4, 8, 28, 4, 4};
      int only = -1;
      logic [31:0] control;
      void'($value$plusargs("split_stream=%d", only));
      setup(2);
      read_port_reg(TARGET_PORT, 'h068, control);
      cpu.port_write(TARGET_PORT, 'h068, control & 32'hFFFF_FF1F);
      wait_idle(20000);
      ref_model.settle_mps();
      check_port_clean(SOURCE_PORT, "enumeration");
      check_port_clean(TARGET_PORT, "enumeration");
      check_credits_back(SOURCE_PORT, "enumeration");

      // The partner model sends an UpdateFC of each class every 64 cycles by default, which takes
      // about 4% of the link from the writes. It is slowed to once in 4096 cycles, well within
      // the Base Specification's limit, so that the writes alone fill the link.
      lp[SOURCE_PORT].update_period = 4096;

      // The four-dword streams use 4 KB blocks of the 1 MB prefetchable BAR. The three-dword
      // streams use 2 KB blocks of BAR0, because that BAR is only 64 KB.
      foreach (sizes[s]) begin
        logic [63:0] base;
        if (only >= 0 && s != only) continue;
        base = four_dw[s] ? bar2(TARGET_PORT, 'h2_0000 * s + offsets[s]) :
            bar0(TARGET_PORT, offsets[s]);

        // each stream starts once in every cycle of the 4-cycle timeslot
        for (int phase = 0; phase < 4; phase++) begin
          while (cycle % 4 != longint'(phase)) @(tick);
          split_stream(base, four_dw[s] ? 'h1000 : 'h800, sizes[s],
                       1 + STREAM_WRITES * (4 * s + phase),
                       '{first_piece[s], TARGET_MPS, last_piece[s]});
        end
      end
    endtask
  endclass

endpackage
