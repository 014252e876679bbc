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
  endclass

endpackage
