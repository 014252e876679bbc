package wk_ref_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // where a tlp entered the block: a link, or one of the host input's sources
  typedef enum int {
    STREAM_LINK,
    STREAM_CPU_WRITE,
    STREAM_CPU_READ,
    STREAM_HOST_CPL,
    STREAM_BLOCK
  } stream_e;

  typedef class wk_host_req;
  typedef class wk_forwarded;

  // one tlp the model expects at an egress port, consumed piece by piece
  class wk_exp;
    wk_tlp tlp;
    int src;
    int dst;
    kind_e kind;
    wk_class_e cls;
    stream_e stream;
    longint unsigned seq;
    longint unsigned t_in;
    longint unsigned t_sure;
    bit ro;
    bit ido;
    bit relaxed;
    logic [15:0] order_id;

    // progress of a write in dwords, or of a completion in bytes
    longint unsigned next_dw;
    longint unsigned end_dw;
    logic [3:0] be[$];
    byte unsigned bytes[$];
    longint unsigned next_byte;
    longint unsigned data_end;
    int bc_left;
    logic [2:0] status;

    // completions the host port forms from an axi read
    wk_axi_txn axi;
    wk_tlp request;
    longint unsigned axi_base;
    bit zero_length;
    bit ambiguous;

    // host requests, whose tag the tracker picks
    wk_host_req host;
    bit any_tag;

    // peer completions, with the forwarded request they answer
    wk_forwarded forward;
    bit final_piece;

    int pieces;

    // the egress mps when the tlp entered, which decides how a write toward a root port is split
    int split_mps;
    bit done;
    bit may_drop;
    bit dropped;
    bit ur_answered;

    // a request answered at containment that may have been released at output p, where both its
    // drop and its table answer are counted
    bit may_count_twice;
    bit host_discard;

    // completions of a dma read whose axi burst was outstanding with no beat back when its port
    // was contained or reset: the bridge consumes and counts its beats and builds nothing
    bit stale;
    longint unsigned t_out;

    // an entry that may have been dropped stops holding a wait for idle at t_settle, and is
    // counted at count_port when that is set
    longint unsigned t_settle = NEVER;
    int count_port = -1;

    // the root port whose reset or containment first put the entry at risk, which counts its drop
    int block_port = -1;

    // completions of a dma read whose data met a double-bit error in the read-data buffer may
    // arrive poisoned, and how many did
    bit may_poison;
    int poisoned;

    // held at the host input when it reinitialized, and counted in HOST_UNCORRECTABLE
    bit host_uncorrectable;

    // a host request toward a blocked port is never presented to the host input, so its drop is
    // not counted
    bit uncounted;

    // a peer request that its input decided while the destination was blocked, which must come
    // back as a ur completion and never reach the destination
    bit decided_blocked;

    // the root port whose return from the blocked state decides the tlp, and whether something
    // else had put it at risk before
    int deciding_port = -1;
    bit risk_before;
    longint unsigned return_low;
    longint unsigned return_high;

    function string sprint();
      string what;
      if (tlp != null) what = tlp.sprint();
      else if (request != null) what = {"completions of ", request.sprint()};
      else what = "completions of a host read";
      if (may_drop) what = {what, ", may be dropped"};
      return $sformatf("%0d->%0d %s", src, dst, what);
    endfunction
  endclass

  // what the address map makes of a cpu burst
  typedef enum int {
    TARGET_PORT_MEM,
    TARGET_PORT_CFG,
    TARGET_LOCAL_CFG,
    TARGET_REG,
    TARGET_DECERR,
    TARGET_BAD_BURST,
    TARGET_NO_BUS,
    TARGET_NO_DEVICE
  } target_e;

  // a cpu burst, from its handshake to its response
  class wk_host_req;
    wk_axi_txn txn;
    target_e target;
    int port;
    int function_index;
    int offset;
    logic [3:0] be;
    logic [31:0] value;
    logic [31:0] known;
    bit cfg;
    bit write;
    wk_exp completions[$];
    wk_exp requests[$];
    int tags[$];
    byte unsigned data[longint unsigned];

    // each beat of a fixed read returns the data of its own request
    logic [127:0] beat_value[$];
    logic [15:0] beat_known[$];
    bit ended[$];
    longint unsigned t_ended;
    bit failed;
    bit timed_out;
    bit blocked;

    // queued at the host input when it reinitialized, so its tracker ends it early
    bit purged;
    int bytes_left[$];
    longint unsigned first_addr[$];
    longint unsigned t_tag;
    int beats_done;
    bit checked;
  endclass

  // peer non-posted request delivered to its port and waiting for completions
  class wk_forwarded;
    int requester_port;
    int target_port;
    logic [15:0] req_id;
    logic [7:0] tag;
    bit ro;
    int bytes_left;
    longint unsigned next_byte;
    wk_exp request;
    wk_exp completions[$];
    bit final_taken;

    // the requester's port was reset or contained after it sent the request, so no table answer
    // may reach it
    bit requester_reset;
  endclass

  // A link's new tlps and the acks and naks delivered to the block, from which the tlps left
  // unacknowledged at each entry to DL_Inactive are bounded. Counts run from the entry before,
  // where the sequence numbers restart at 0 and ACKD_SEQ at 4095.
  class wk_replay_watch;
    // The specification gives no cycle count from an ack on the receive stream to ACKD_SEQ, nor
    // from the rise of link_disable or the fall of link_up to DL_Inactive. An ack or a packet end
    // within this many cycles of the entry is taken as either before or after it, which is four
    // times the receive path latency of the data link layer chapter.
    localparam int SETTLE_CYCLES = 8;

    longint unsigned sent;
    longint unsigned acked;
    longint unsigned accepted;
    bit number_maybe;
    bit open;
    bit open_new;
    logic [11:0] open_seq;
    longint unsigned nullified[$];
    longint unsigned nullified_cycle[$];

    // counts as they stood in each of the last cycles of the link
    longint unsigned history_cycle[$];
    longint unsigned history_sent[$];
    longint unsigned history_acked[$];

    bit closing;
    longint unsigned entered;
    longint unsigned sent_sure;
    longint unsigned acked_sure;
    bit framer_maybe;
    string detail;

    // One row per entry to DL_Inactive, with the most tlps that the partner never accepted and
    // that the block may count there instead of in their class.
    longint unsigned entry_cycle[$];
    int low[$];
    int high[$];
    int unaccepted[$];

    function void restart();
      sent = 0;
      acked = 0;
      accepted = 0;
      number_maybe = 1'b0;
      open = 1'b0;
      open_new = 1'b0;
      nullified.delete();
      nullified_cycle.delete();
      history_cycle.delete();
      history_sent.delete();
      history_acked.delete();
      closing = 1'b0;
    endfunction

    function new();
      restart();
    endfunction

    // distance of a sequence number ahead of the next new one, 2048 and above for one behind it
    function int ahead(logic [11:0] seq);
      return int'(12'(seq - 12'(sent)));
    endfunction

    // A new packet that was nullified may still have used its number, when the block cut it
    // short. The next new packet tells.
    function void new_packet(logic [11:0] seq);
      int distance = ahead(seq);
      if (distance >= 2048 || !number_maybe) return;
      if (distance == 1) sent++;
      number_maybe = 1'b0;
    endfunction

    function void tx_beat(bit sop, bit eop, bit tlp, logic [11:0] seq, bit nullify,
                          longint unsigned now);
      int distance;
      if (sop) begin
        open = tlp;
        open_seq = seq;
        if (tlp) new_packet(seq);
        open_new = tlp && ahead(seq) < 2048;
      end
      if (!eop || !open) return;
      open = 1'b0;
      open_new = 1'b0;
      distance = ahead(open_seq);
      if (distance < 2048) begin
        sent += longint'(distance) + (nullify ? 0 : 1);
        number_maybe = nullify;
      end else if (nullify) begin
        longint unsigned index = sent - 64'(4096 - distance);
        bit known = 1'b0;
        foreach (nullified[i]) if (nullified[i] == index) known = 1'b1;
        if (!known) begin
          nullified.push_back(index);
          nullified_cycle.push_back(now);
        end
      end
    endfunction

    // an ack or nak frees every tlp up to its sequence number when it passes the validity test
    function void acknowledge(logic [11:0] seq);
      longint unsigned behind = longint'(12'(12'(sent) - 12'd1 - seq));
      if (behind > sent - acked) return;
      if (sent - behind > acked) acked = sent - behind;
    endfunction

    function void tick(bit active, longint unsigned now);
      if (closing) return;
      if (!active) return;
      history_cycle.push_back(now);
      history_sent.push_back(sent);
      history_acked.push_back(acked);
      while (history_cycle.size() > SETTLE_CYCLES + 1) begin
        void'(history_cycle.pop_front());
        void'(history_sent.pop_front());
        void'(history_acked.pop_front());
      end
    endfunction

    // the link has just stopped, and traffic toward the port is still held in the block
    function void enter_inactive(longint unsigned now, bit traffic_held);
      closing = 1'b1;
      entered = now;
      sent_sure = 0;
      acked_sure = 0;
      if (history_cycle.size() != 0 && history_cycle[0] + SETTLE_CYCLES <= now) begin
        sent_sure  = history_sent[0];
        acked_sure = history_acked[0];
      end
      framer_maybe = traffic_held;
    endfunction

    // Beyond the tlps seen to end on the link, the one cut off may hold a number, and so may one
    // more whose first beat never reached the link while traffic toward the port was held. A
    // nullified new packet may have used a number as well.
    function void close(longint unsigned now);
      longint unsigned sent_all = sent;
      int ahead = (open && open_new ? 1 : 0) + (framer_maybe ? 1 : 0);
      longint signed   least;
      longint signed   most;
      if (!closing || now < entered + SETTLE_CYCLES) return;
      detail = $sformatf(
          "sent %0d/%0d acked %0d/%0d accepted %0d open %0d/%0d framer %0d number %0d nullified %0d",
          sent_sure,
          sent,
          acked_sure,
          acked,
          accepted,
          open,
          open_new,
          framer_maybe,
          number_maybe,
          nullified.size()
      );
      sent_all += longint'(ahead) + (number_maybe ? 1 : 0);
      least = longint'(sent_sure) - longint'(acked);
      most  = longint'(sent_all) - longint'(acked_sure);

      // A replay nullified for a double-bit error is counted in DISCARD_UNCORRECTABLE instead,
      // unless an ack freed it first. One nullified at the entry may instead have been cut short
      // by it and still be a replay discard.
      foreach (nullified[i]) begin
        if (nullified[i] >= acked_sure && nullified_cycle[i] + SETTLE_CYCLES < entered) most--;
        if (nullified[i] >= acked) least--;
      end
      if (least < 0) least = 0;
      if (most < 0) most = 0;
      entry_cycle.push_back(entered);
      low.push_back(int'(least));
      high.push_back(int'(most));
      unaccepted.push_back(sent_all > accepted ? int'(sent_all - accepted) : 0);
      restart();
    endfunction
  endclass

endpackage
