package wk_ingress_model_pkg;

  typedef byte unsigned tlp_bytes_t[$];

  // tlp kinds by fmt and type, as the encoding tables list them
  typedef enum int {
    KIND_BAD,
    KIND_MRD,
    KIND_MRDLK,
    KIND_MWR,
    KIND_IORD,
    KIND_IOWR,
    KIND_CFGRD0,
    KIND_CFGWR0,
    KIND_CFGRD1,
    KIND_CFGWR1,
    KIND_MSG,
    KIND_MSGD,
    KIND_CPL,
    KIND_CPLD,
    KIND_CPLLK,
    KIND_CPLDLK,
    KIND_FETCHADD,
    KIND_SWAP,
    KIND_CAS
  } kind_e;

  typedef enum int {
    CLASS_P   = 0,
    CLASS_NP  = 1,
    CLASS_CPL = 2
  } class_e;

  typedef enum int {
    OUT_NONE,
    OUT_COMMIT,
    OUT_REJECT,
    OUT_UR
  } out_e;

  // error event positions of the error interface
  localparam int EV_NONE = -1;
  localparam int EV_POISONED = 10;
  localparam int EV_UNEXPECTED_CPL = 14;
  localparam int EV_RCV_OVERFLOW = 15;
  localparam int EV_MALFORMED = 16;
  localparam int EV_UNSUPPORTED = 17;
  localparam int EV_MSG_COR = 5;
  localparam int EV_MSG_NONFATAL = 20;
  localparam int EV_MSG_FATAL = 21;

  localparam int HOST = 8;
  localparam int PORTS = 8;

  typedef struct {
    bit [2:0]  fmt;
    bit [4:0]  kind;
    bit [2:0]  tc;
    bit        td;
    bit        ep;
    bit [2:0]  attr;
    bit [9:0]  length;
    bit [15:0] requester_id;
    bit [7:0]  tag;
    bit [3:0]  first_be;
    bit [3:0]  last_be;
    bit [63:0] address;
    bit [15:0] completer_id;
    bit [2:0]  status;
    bit [11:0] byte_count;
    bit [6:0]  lower_address;
    bit [15:0] target_id;
    bit [9:0]  register_number;
    bit [7:0]  msg_code;
    int        payload_adjust;
  } tlp_desc_t;

  typedef struct {
    bit [31:20] mem_base[PORTS];
    bit [31:20] mem_limit[PORTS];
    bit [63:20] pref_base[PORTS];
    bit [63:20] pref_limit[PORTS];
    bit [7:0]   sec_bus[PORTS];
    bit [7:0]   sub_bus[PORTS];
    bit         mem_enable[PORTS];
    bit         bus_master;
    bit         ido_cpl_en;
    int         mps_bytes;
    int         peer_mps_bytes[PORTS];
  } route_cfg_t;

  typedef struct {
    out_e       out;
    tlp_bytes_t bytes;
    bit         closing;
    int         dest;
    int         cls;
    bit         ro;
    bit         ido;
    bit         relaxed;
    bit [15:0]  order_id;
    bit         poisoned;
    int         event_bit;
    bit         event_with_hdr;
    bit [127:0] event_hdr;
    bit         dropped;
    int         intx_assert;
    int         intx_deassert;
    bit         settle;
    int         settle_cls;
    int         take_hdr;
    int         take_data;
    int         free_hdr;
    int         free_data;
  } outcome_t;

  function automatic tlp_desc_t blank();

    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = '{default: 0};
    d.first_be = 4'hf;
    return d;
  endfunction

  function automatic outcome_t no_outcome();

    /*verilator no_inline_task*/
    outcome_t o;
    o.out = OUT_NONE;
    o.bytes = {};
    o.closing = 0;
    o.dest = 0;
    o.cls = 0;
    o.ro = 0;
    o.ido = 0;
    o.relaxed = 0;
    o.order_id = '0;
    o.poisoned = 0;
    o.event_bit = EV_NONE;
    o.event_with_hdr = 1;
    o.event_hdr = '0;
    o.dropped = 0;
    o.intx_assert = -1;
    o.intx_deassert = -1;
    o.settle = 0;
    o.settle_cls = 0;
    o.take_hdr = 0;
    o.take_data = 0;
    o.free_hdr = 0;
    o.free_data = 0;
    return o;
  endfunction

  // header layout as cocotbext-pcie packs it, every dword big-endian
  function automatic tlp_bytes_t build(tlp_desc_t d);
    /*verilator no_inline_task*/
    tlp_bytes_t b;
    int payload;
    b.push_back({d.fmt, d.kind});
    b.push_back({1'b0, d.tc, 1'b0, d.attr[2], 2'b00});
    b.push_back({d.td, d.ep, d.attr[1:0], 2'b00, d.length[9:8]});
    b.push_back(d.length[7:0]);
    if (d.kind == 5'h0a || d.kind == 5'h0b) begin
      b.push_back(d.completer_id[15:8]);
      b.push_back(d.completer_id[7:0]);
      b.push_back({d.status, 1'b0, d.byte_count[11:8]});
      b.push_back(d.byte_count[7:0]);
      b.push_back(d.requester_id[15:8]);
      b.push_back(d.requester_id[7:0]);
      b.push_back(d.tag);
      b.push_back({1'b0, d.lower_address});
    end else if (d.kind[4:3] == 2'b10) begin
      b.push_back(d.requester_id[15:8]);
      b.push_back(d.requester_id[7:0]);
      b.push_back(d.tag);
      b.push_back(d.msg_code);
      if (d.kind[2:0] == 3'b010) begin
        b.push_back(d.target_id[15:8]);
        b.push_back(d.target_id[7:0]);
        repeat (6) b.push_back(8'h00);
      end else begin
        for (int i = 7; i >= 0; i--) b.push_back(d.address[8*i+:8]);
      end
    end else if (d.kind == 5'h04 || d.kind == 5'h05) begin
      b.push_back(d.requester_id[15:8]);
      b.push_back(d.requester_id[7:0]);
      b.push_back(d.tag);
      b.push_back({d.last_be, d.first_be});
      b.push_back(d.target_id[15:8]);
      b.push_back(d.target_id[7:0]);
      b.push_back({4'h0, d.register_number[9:6]});
      b.push_back({d.register_number[5:0], 2'b00});
    end else begin
      b.push_back(d.requester_id[15:8]);
      b.push_back(d.requester_id[7:0]);
      b.push_back(d.tag);
      b.push_back({d.last_be, d.first_be});
      if (d.fmt[0]) begin
        for (int i = 7; i >= 1; i--) b.push_back(d.address[8*i+:8]);
        b.push_back({d.address[7:2], 2'b00});
      end else begin
        for (int i = 3; i >= 1; i--) b.push_back(d.address[8*i+:8]);
        b.push_back({d.address[7:2], 2'b00});
      end
    end
    if (d.fmt[0] && b.size() < 16) begin
      while (b.size() < 16) b.push_back(8'h00);
    end
    payload = d.fmt[1] ? ((d.length == 0) ? 4096 : 4 * int'(d.length)) : 0;
    payload += d.payload_adjust;
    for (int i = 0; i < payload; i++) b.push_back(8'($urandom));
    if (d.td) repeat (4) b.push_back(8'($urandom));
    return b;
  endfunction

  function automatic kind_e kind_of(bit [2:0] fmt, bit [4:0] kind);

    /*verilator no_inline_task*/
    case ({
      fmt, kind
    })
      {3'd0, 5'h00}, {3'd1, 5'h00} : return KIND_MRD;
      {3'd0, 5'h01}, {3'd1, 5'h01} : return KIND_MRDLK;
      {3'd2, 5'h00}, {3'd3, 5'h00} : return KIND_MWR;
      {3'd0, 5'h02} : return KIND_IORD;
      {3'd2, 5'h02} : return KIND_IOWR;
      {3'd0, 5'h04} : return KIND_CFGRD0;
      {3'd2, 5'h04} : return KIND_CFGWR0;
      {3'd0, 5'h05} : return KIND_CFGRD1;
      {3'd2, 5'h05} : return KIND_CFGWR1;
      {3'd0, 5'h0a} : return KIND_CPL;
      {3'd2, 5'h0a} : return KIND_CPLD;
      {3'd0, 5'h0b} : return KIND_CPLLK;
      {3'd2, 5'h0b} : return KIND_CPLDLK;
      {3'd2, 5'h0c}, {3'd3, 5'h0c} : return KIND_FETCHADD;
      {3'd2, 5'h0d}, {3'd3, 5'h0d} : return KIND_SWAP;
      {3'd2, 5'h0e}, {3'd3, 5'h0e} : return KIND_CAS;
      default: begin
        if (kind[4:3] == 2'b10) begin
          if (fmt == 3'd1) return KIND_MSG;
          if (fmt == 3'd3) return KIND_MSGD;
        end
        return KIND_BAD;
      end
    endcase
  endfunction

  function automatic int class_of(kind_e k);

    /*verilator no_inline_task*/
    case (k)
      KIND_MWR, KIND_MSG, KIND_MSGD: return CLASS_P;
      KIND_CPL, KIND_CPLD, KIND_CPLLK, KIND_CPLDLK: return CLASS_CPL;
      default: return CLASS_NP;
    endcase
  endfunction

  // a port claims an address with its memory space enabled, and a bus with a secondary bus
  function automatic bit in_window(route_cfg_t cfg, int p, bit [63:0] address);
    /*verilator no_inline_task*/
    bit mem;
    bit pref;
    mem = address[63:32] == 0 && address[31:20] >= cfg.mem_base[p] &&
        address[31:20] <= cfg.mem_limit[p];
    pref = address[63:20] >= cfg.pref_base[p] && address[63:20] <= cfg.pref_limit[p];
    return cfg.mem_enable[p] && (mem || pref);
  endfunction

  function automatic bit in_bus(route_cfg_t cfg, int p, bit [7:0] bus);

    /*verilator no_inline_task*/
    return cfg.sec_bus[p] != 0 && bus >= cfg.sec_bus[p] && bus <= cfg.sub_bus[p];
  endfunction

  // lowest claiming port, or -1
  function automatic int address_owner(route_cfg_t cfg, bit [63:0] address);
    /*verilator no_inline_task*/
    for (int p = 0; p < PORTS; p++) begin
      if (in_window(cfg, p, address)) return p;
    end
    return -1;
  endfunction

  function automatic int bus_owner(route_cfg_t cfg, bit [7:0] bus);

    /*verilator no_inline_task*/
    for (int p = 0; p < PORTS; p++) begin
      if (in_bus(cfg, p, bus)) return p;
    end
    return -1;
  endfunction

  function automatic bit [127:0] first_beat(tlp_bytes_t b);

    /*verilator no_inline_task*/
    bit [127:0] beat;
    beat = '0;
    for (int i = 0; i < 16 && i < b.size(); i++) beat[8*i+:8] = b[i];
    return beat;
  endfunction

  // the checks and routing of a root port's ingress
  function automatic outcome_t predict(tlp_bytes_t b, bit good, int port, route_cfg_t cfg,
                                       int room_hdr[3], int room_data[3]);
    /*verilator no_inline_task*/
    outcome_t o;
    bit [2:0] fmt;
    bit [4:0] type_field;
    kind_e kind;
    bit has_data;
    int length;
    int expected;
    int need_data;
    bit overflow;
    bit length_ok;
    bit [63:0] address;
    bit malformed;
    int verdict;
    int dest;
    bit [7:0] bus;
    bit [7:0] code;
    int action;
    bit poisoned;
    bit forwardable;
    int last_beat;
    enum int {
      V_FORWARD,
      V_POISONED,
      V_MALFORMED,
      V_UR,
      V_UNEXPECTED,
      V_TERMINATE
    } v;
    int owner;

    o = no_outcome();
    o.event_hdr = first_beat(b);

    fmt = b[0][7:5];
    type_field = b[0][4:0];
    kind = kind_of(fmt, type_field);
    has_data = fmt[1];
    length = int'({b[2][1:0], b[3]});
    if (length == 0) length = 1024;
    poisoned = b[2][6];
    expected = (fmt[0] ? 16 : 12) + (has_data ? 4 * length : 0) + (b[2][7] ? 4 : 0);
    length_ok = b.size() == expected;
    need_data = has_data ? (length + 3) / 4 : 0;
    o.cls = class_of(kind);
    overflow = kind != KIND_BAD && (room_hdr[o.cls] < 1 || room_data[o.cls] < need_data);
    if (fmt[0]) begin
      for (int i = 8; i < 16; i++) address = {address[55:0], b[i]};
    end else begin
      address = {32'h0, b[8], b[9], b[10], b[11]};
    end
    address[1:0] = 2'b00;
    bus = b[8];
    code = b[7];

    malformed = kind == KIND_BAD || b[1][6:4] != 0 || (has_data && 4 * length > cfg.mps_bytes) ||
        ((kind == KIND_MRD || kind == KIND_MWR || kind == KIND_MRDLK) &&
         int'(address[11:0]) + 4 * length > 4096);

    // routing
    v = V_FORWARD;
    dest = HOST;
    action = 0;
    if (malformed) begin
      v = V_MALFORMED;
    end else begin
      case (kind)
        KIND_MRDLK, KIND_IORD, KIND_IOWR, KIND_CFGRD0, KIND_CFGWR0, KIND_CFGRD1, KIND_CFGWR1,
            KIND_FETCHADD, KIND_SWAP, KIND_CAS:
        v = V_UR;
        KIND_MRD, KIND_MWR: begin
          owner = address_owner(cfg, address);
          if (owner == port || !cfg.bus_master) v = V_UR;
          else if (owner >= 0) dest = owner;
        end
        KIND_CPL, KIND_CPLD: begin
          if ({b[8], b[9]} != 16'h0000) begin
            owner = bus_owner(cfg, bus);
            if (owner == port || owner < 0) v = V_UNEXPECTED;
            else dest = owner;
          end
        end
        KIND_CPLLK, KIND_CPLDLK: v = V_UNEXPECTED;
        default: begin
          v = V_TERMINATE;
          case (type_field[2:0])
            3'd1: begin
              owner = address_owner(cfg, address);
              if (owner == port) v = V_UR;
              else if (owner >= 0) begin
                v = V_FORWARD;
                dest = owner;
              end
            end
            3'd2: begin
              owner = bus_owner(cfg, bus);
              if (owner >= 0 && owner != port) begin
                v = V_FORWARD;
                dest = owner;
              end
            end
            3'd3: v = V_UR;
            default: ;
          endcase
          if (v == V_TERMINATE) begin
            if (code >= 8'h20 && code <= 8'h23) action = 1;
            else if (code >= 8'h24 && code <= 8'h27) action = 2;
            else if (code == 8'h30) action = 3;
            else if (code == 8'h31) action = 4;
            else if (code == 8'h32 || code == 8'h33) action = 5;
            else if (code == 8'h18 || code == 8'h1a || code == 8'h1b || code == 8'h7f) action = 0;
            else v = V_UR;
          end
        end
      endcase
    end
    // a digest would not survive the cut to a smaller egress mps
    if (v == V_FORWARD && b[2][7] && (kind == KIND_MWR || kind == KIND_CPLD) && dest != HOST &&
        4 * length > cfg.peer_mps_bytes[dest]) begin
      v = V_MALFORMED;
    end
    if (v == V_FORWARD && poisoned && o.cls != CLASS_CPL && dest == HOST) v = V_POISONED;
    forwardable = v == V_FORWARD && !overflow;

    // beats that reach the store before a rejection
    last_beat   = (expected - 1) / 16;
    if (forwardable && (!good || !length_ok)) begin
      o.out = OUT_REJECT;
      for (int i = 0; i < b.size() && i < 16 * (last_beat + 1); i++) o.bytes.push_back(b[i]);
    end
    if (!good) return o;

    if (kind == KIND_BAD) begin
      o.event_bit = EV_MALFORMED;
      return o;
    end
    if (overflow) begin
      o.event_bit = EV_RCV_OVERFLOW;
      return o;
    end

    o.settle = 1;
    o.settle_cls = o.cls;
    o.free_hdr = 1;
    o.free_data = need_data;
    if (v == V_MALFORMED || !length_ok) begin
      o.event_bit = EV_MALFORMED;
      return o;
    end

    case (v)
      V_FORWARD: begin
        o.out = OUT_COMMIT;
        o.bytes = b;
        o.dest = dest;
        o.ro = b[2][5];
        o.ido = b[1][2];
        o.relaxed = kind == KIND_CPL && b[6][7:5] == 3'b000;
        o.order_id = {b[4], b[5]};
        o.poisoned = poisoned;
        o.take_hdr = 1;
        o.take_data = need_data;
        o.free_hdr = 0;
        o.free_data = 0;
        if (poisoned) o.event_bit = EV_POISONED;
      end
      V_POISONED, V_UR: begin
        o.event_bit = (v == V_UR) ? EV_UNSUPPORTED : EV_POISONED;
        if (o.cls == CLASS_NP) begin
          o.out = OUT_UR;
          o.bytes = ur_completion(b, kind, port, cfg.ido_cpl_en);
          o.dest = port;
          o.cls = CLASS_CPL;
          o.ro = b[2][5];
          o.ido = b[1][2] && cfg.ido_cpl_en;
          o.relaxed = kind == KIND_IOWR || kind == KIND_CFGWR0 || kind == KIND_CFGWR1;
          o.order_id = 16'((port + 1) << 3);
          o.take_hdr = 1;
          o.free_hdr = 0;
        end
      end
      V_UNEXPECTED: o.event_bit = EV_UNEXPECTED_CPL;
      default: begin
        o.event_with_hdr = 0;
        case (action)
          1: o.intx_assert = int'(code[1:0]);
          2: o.intx_deassert = int'(code[1:0]);
          3: o.event_bit = EV_MSG_COR;
          4: o.event_bit = EV_MSG_NONFATAL;
          5: o.event_bit = EV_MSG_FATAL;
          default: o.dropped = 1;
        endcase
      end
    endcase
    return o;
  endfunction

  // completion with unsupported request status for a rejected non-posted request
  function automatic tlp_bytes_t ur_completion(tlp_bytes_t r, kind_e kind, int port,
                                               bit ido_enable);
    /*verilator no_inline_task*/
    tlp_bytes_t c;
    int length;
    bit [3:0] first_be;
    bit [3:0] end_be;
    int first_skip;
    int last_skip;
    int count;
    int lower;
    length = int'({r[2][1:0], r[3]});
    if (length == 0) length = 1024;
    first_be = r[7][3:0];
    end_be = (length == 1) ? first_be : r[7][7:4];
    first_skip = first_be[0] ? 0 : first_be[1] ? 1 : first_be[2] ? 2 : 3;
    last_skip = end_be[3] ? 0 : end_be[2] ? 1 : end_be[1] ? 2 : end_be[0] ? 3 : 0;
    case (kind)
      KIND_MRD, KIND_MRDLK: begin
        count = 4 * length - first_skip - last_skip;
        lower = r[0][5] ? int'(r[15]) : int'(r[11]);
        lower = (lower & 'h7c) + first_skip;
      end
      default: begin
        count = 4;
        lower = 0;
      end
    endcase
    c.push_back(8'h0a);
    c.push_back({r[1][7], r[1][6:4], r[1][3], r[1][2] && ido_enable, 2'b00});
    c.push_back({2'b00, r[2][5:4], 4'b0000});
    c.push_back(8'h00);
    c.push_back(8'h00);
    c.push_back(8'((port + 1) << 3));
    c.push_back({3'b001, 1'b0, 4'(count >> 8)});
    c.push_back(8'(count));
    c.push_back(r[4]);
    c.push_back(r[5]);
    c.push_back(r[6]);
    c.push_back(8'(lower));
    return c;
  endfunction

endpackage
