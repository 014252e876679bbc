module wk_tl_ingress
  import wk_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    wk_tlp_if.dst            rx,
    wk_tlp_if.src            tlp_out,
    wk_fc_if.ingress         fc,
    wk_credit_ret_if.ingress credit_ret,
    wk_port_cfg_if.route     route     [NUM_ROOT_PORTS],
    wk_port_cfg_if.port      cfg,
    wk_contain_if.unit       contain,
    wk_err_if.src            err,

    output logic [3:0] intx,
    output logic       msg_dropped,

    // the data link layer is in fc_init2
    input logic fc_init2
);

  localparam int UPDATE_WAIT = 32;
  localparam int REFRESH_CYCLES = 2048;
  localparam int INDEX_W = 9;

  // root port p is device p + 1 of bus 0
  localparam logic [15:0] PORT_ID = 16'((PORT + 1) << 3);
  localparam logic [NBYTES_W-1:0] CPL_BYTES = NBYTES_W'(12);
  localparam logic [7:0] MSG_PM_PME = 8'h18;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1B;
  localparam logic [7:0] MSG_PME_TO_ACK_ALT = 8'h1A;
  localparam logic [7:0] MSG_ERR_FATAL_ALT = 8'h32;
  localparam logic [7:0] MSG_VENDOR_TYPE1 = 8'h7F;

  if (STORE_CELLS_P + STORE_CELLS_NP + STORE_CELLS_CPL > VOQ_CELLS) begin : g_bad_pools
    $error("store pools exceed the cell store");
  end

  // fields used only on the first beat
  typedef struct packed {
    logic is_mem;
    logic is_unsupported_type;
    logic is_cpl;
    logic is_cpl_locked;
    logic header_malformed;
    logic relaxed_cpl;
  } kind_info_t;

  // fields kept until the last beat
  typedef struct packed {
    logic                     bad_format;
    wk_class_e                cls;
    logic                     poisoned;
    logic                     ur_relaxed;
    logic [DATA_CREDIT_W-1:0] data_credits;
    logic [INDEX_W-1:0]       last_index;
    logic [NBYTES_W-1:0]      last_nbytes;
    logic [BYTE_COUNT_W-1:0]  ur_byte_count;
    logic [6:0]               ur_lower_address;
  } tlp_info_t;

  typedef struct packed {
    kind_info_t kind;
    tlp_info_t  tlp;
  } hdr_info_t;

  typedef enum logic [2:0] {
    VERDICT_FORWARD,
    VERDICT_POISONED,
    VERDICT_MALFORMED,
    VERDICT_UNSUPPORTED,
    VERDICT_UNEXPECTED,
    VERDICT_TERMINATE
  } verdict_e;

  typedef enum logic [2:0] {
    ACTION_DROP,
    ACTION_ASSERT,
    ACTION_DEASSERT,
    ACTION_ERR_COR,
    ACTION_ERR_NONFATAL,
    ACTION_ERR_FATAL
  } action_e;

  function automatic hdr_info_t decode(input logic [BEAT_W-1:0] hdr, input wk_mps_e mps);
    hdr_info_t                    info;
    logic      [             2:0] fmt;
    logic      [             4:0] kind;
    logic                         has_data;
    logic                         four_dw;
    logic      [            10:0] length;
    logic      [             9:0] offset;
    logic                         is_read_locked;
    logic                         is_io;
    logic                         is_cfg;
    logic                         is_atomic;
    logic                         is_msg;
    logic                         format_ok;
    logic      [            10:0] mps_dw;
    logic      [            11:0] end_dw;
    logic      [            12:0] end_offset;
    logic      [             3:0] first_be;
    logic      [             3:0] end_be;
    logic      [             1:0] first_pad;
    logic      [             1:0] last_pad;
    logic      [BYTE_COUNT_W-1:0] read_bytes;

    fmt = tlp_fmt(hdr);
    kind = tlp_type(hdr);
    has_data = fmt[1];
    four_dw = fmt[0];
    length = (tlp_length(hdr) == '0) ? 11'd1024 : {1'b0, tlp_length(hdr)};
    offset = 10'(tlp_address(hdr) >> 2);

    info.kind.is_mem = kind == TYPE_MEM;
    is_read_locked = kind == TYPE_MEM_LOCKED;
    is_io = kind == TYPE_IO;
    is_cfg = kind == TYPE_CFG0 || kind == TYPE_CFG1;
    is_atomic = kind == TYPE_FETCH_ADD || kind == TYPE_SWAP || kind == TYPE_CAS;
    info.kind.is_cpl = kind == TYPE_CPL;
    info.kind.is_cpl_locked = kind == TYPE_CPL_LOCKED;
    is_msg = kind[4:3] == TYPE_MSG_HI;
    info.kind.is_unsupported_type = is_read_locked || is_io || is_cfg || is_atomic;

    // fmt and type pairs
    format_ok = info.kind.is_mem || (is_read_locked && !has_data) ||
        ((is_io || is_cfg || info.kind.is_cpl || info.kind.is_cpl_locked) && !four_dw) ||
        (is_atomic && has_data) || (is_msg && four_dw);
    info.tlp.bad_format = fmt[2] || !format_ok;

    if (info.kind.is_mem) info.tlp.cls = has_data ? CLS_P : CLS_NP;
    else if (info.kind.is_unsupported_type) info.tlp.cls = CLS_NP;
    else if (info.kind.is_cpl || info.kind.is_cpl_locked) info.tlp.cls = CLS_CPL;
    else info.tlp.cls = CLS_P;

    // header checks
    mps_dw = 11'd32 << mps;
    end_dw = {2'b00, offset} + {1'b0, length};
    info.kind.header_malformed = tlp_tc(hdr) != '0 || (has_data && length > mps_dw) ||
        ((info.kind.is_mem || is_read_locked) && end_dw > 12'd1024);
    info.tlp.poisoned = tlp_ep(hdr);
    info.kind.relaxed_cpl = info.kind.is_cpl && !has_data && cpl_status(hdr) == CPL_SC;
    info.tlp.ur_relaxed = (is_io || is_cfg) && has_data;
    info.tlp.data_credits = has_data ? DATA_CREDIT_W'((length + 11'd3) >> 2) : '0;

    // expected size
    end_offset = (has_data ? {length, 2'b00} : 13'd0) + (four_dw ? 13'd15 : 13'd11) +
        (tlp_td(hdr) ? 13'd4 : 13'd0);
    info.tlp.last_index = end_offset[12:4];
    info.tlp.last_nbytes = {1'b0, end_offset[3:0]} + 1'b1;

    // byte count and lower address of a ur completion
    first_be = tlp_first_be(hdr);
    end_be = (length == 11'd1) ? first_be : tlp_last_be(hdr);
    casez (first_be)
      4'b???1: first_pad = 2'd0;
      4'b??10: first_pad = 2'd1;
      4'b?100: first_pad = 2'd2;
      default: first_pad = 2'd3;
    endcase
    casez (end_be)
      4'b1???: last_pad = 2'd0;
      4'b01??: last_pad = 2'd1;
      4'b001?: last_pad = 2'd2;
      4'b0001: last_pad = 2'd3;
      default: last_pad = 2'd0;
    endcase

    // 4096 bytes wraps to the field's zero encoding
    read_bytes = BYTE_COUNT_W'({length, 2'b00}) - BYTE_COUNT_W'(first_pad) -
        BYTE_COUNT_W'(last_pad);
    if (info.kind.is_mem || is_read_locked) begin
      info.tlp.ur_byte_count = read_bytes;
      info.tlp.ur_lower_address = {offset[4:0], first_pad};
    end else begin
      info.tlp.ur_byte_count = BYTE_COUNT_W'(4);
      info.tlp.ur_lower_address = '0;
    end
    return info;
  endfunction

  function automatic logic [BEAT_W-1:0] ur_completion(input logic [BEAT_W-1:0] hdr, input logic ido,
                                                      input logic [BYTE_COUNT_W-1:0] byte_count,
                                                      input logic [6:0] lower_address);
    logic [BEAT_W-1:0] beat;
    beat = '0;
    beat[7:0] = {FMT_3DW_NODATA, TYPE_CPL};
    beat[15:8] = {hdr[15], tlp_tc(hdr), hdr[11], ido, 2'b00};
    beat[23:16] = {2'b00, hdr[21:20], 4'b0000};
    beat[39:32] = PORT_ID[15:8];
    beat[47:40] = PORT_ID[7:0];
    beat[55:48] = {CPL_UR, 1'b0, byte_count[11:8]};
    beat[63:56] = byte_count[7:0];
    beat[79:64] = hdr[47:32];
    beat[87:80] = tlp_tag(hdr);
    beat[95:88] = {1'b0, lower_address};
    return beat;
  endfunction

  // lowest claiming port wins, none gives the host
  function automatic logic [PORT_W-1:0] lowest(input logic [NUM_ROOT_PORTS-1:0] claims);
    lowest = PORT_W'(HOST_PORT);
    for (int p = NUM_ROOT_PORTS - 1; p >= 0; p--) begin
      if (claims[p]) lowest = PORT_W'(p);
    end
  endfunction

  // routing registers of every root port
  logic    [NUM_ROOT_PORTS-1:0][31:20] mem_base;
  logic    [NUM_ROOT_PORTS-1:0][31:20] mem_limit;
  logic    [NUM_ROOT_PORTS-1:0][63:20] pref_base;
  logic    [NUM_ROOT_PORTS-1:0][63:20] pref_limit;
  logic    [NUM_ROOT_PORTS-1:0][  7:0] sec_bus;
  logic    [NUM_ROOT_PORTS-1:0][  7:0] sub_bus;
  logic    [NUM_ROOT_PORTS-1:0]        mem_enable;
  wk_mps_e [NUM_ROOT_PORTS-1:0]        port_mps;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_route
    assign port_mps[p]   = route[p].mps;
    assign mem_base[p]   = route[p].mem_base;
    assign mem_limit[p]  = route[p].mem_limit;
    assign pref_base[p]  = route[p].pref_base;
    assign pref_limit[p] = route[p].pref_limit;
    assign sec_bus[p]    = route[p].sec_bus;
    assign sub_bus[p]    = route[p].sub_bus;
    assign mem_enable[p] = route[p].mem_enable;
  end

  logic                              port_off;
  logic                              rx_take;
  logic                              in_tlp_q;
  logic         [       INDEX_W-1:0] index_q;
  logic         [       INDEX_W-1:0] rx_index;

  logic                              a_valid_q;
  logic         [        BEAT_W-1:0] a_data_q;
  logic                              a_sop_q;
  logic                              a_eop_q;
  logic         [      NBYTES_W-1:0] a_nbytes_q;
  logic                              a_good_q;
  logic         [       INDEX_W-1:0] a_index_q;
  hdr_info_t                         a_info_q;

  logic                              b_valid_q;
  logic         [        BEAT_W-1:0] b_data_q;
  logic                              b_sop_q;
  logic                              b_eop_q;
  logic         [      NBYTES_W-1:0] b_nbytes_q;
  logic                              b_good_q;
  logic         [       INDEX_W-1:0] b_index_q;
  hdr_info_t                         b_info_q;

  logic         [NUM_ROOT_PORTS-1:0] window_claim;
  logic         [NUM_ROOT_PORTS-1:0] bus_claim;
  logic                              requester_zero;

  tlp_info_t                         c_info_q;
  logic         [        BEAT_W-1:0] c_hdr_q;
  verdict_e                          c_verdict_q;
  action_e                           c_action_q;
  logic                              c_overflow_q;
  logic                              c_forward_q;
  wk_tlp_meta_t                      c_meta_q;
  logic                              c_overrun_q;
  logic                              c_drop_q;
  logic                              c_open_q;

  logic         [        PORT_W-1:0] window_dest;
  logic         [        PORT_W-1:0] bus_dest;
  logic         [               7:0] code;
  logic         [               2:0] msg_route;
  verdict_e                          first_verdict;
  action_e                           first_action;
  logic         [        PORT_W-1:0] first_dest;
  wk_tlp_meta_t                      first_meta;
  logic                              check_overflow;

  tlp_info_t                         info;
  logic         [        BEAT_W-1:0] hdr;
  verdict_e                          verdict;
  action_e                           action;
  logic                              overflow;
  logic                              forward;
  wk_tlp_meta_t                      meta;
  logic         [               1:0] intx_index;
  logic                              overrun;
  logic                              length_ok;
  logic                              last_beat;
  logic                              settle_valid;
  logic                              settle_hold_hdr;
  logic                              settle_hold_data;
  logic         [       NUM_ERR-1:0] events;
  logic                              with_header;
  logic                              dropped;
  logic                              send_ur;
  logic         [               3:0] intx_next;

  logic                              out_valid;
  logic         [        BEAT_W-1:0] out_data;
  logic                              out_sop;
  logic                              out_eop;
  logic         [      NBYTES_W-1:0] out_nbytes;
  logic                              out_good;
  wk_tlp_meta_t                      out_meta;

  logic                              out_valid_q;
  logic         [        BEAT_W-1:0] out_data_q;
  logic                              out_sop_q;
  logic                              out_eop_q;
  logic         [      NBYTES_W-1:0] out_nbytes_q;
  logic                              out_good_q;
  wk_tlp_meta_t                      out_meta_q;
  logic         [       NUM_ERR-1:0] events_q;
  logic                              with_header_q;
  logic         [        BEAT_W-1:0] err_hdr_q;
  logic                              dropped_q;
  logic         [               3:0] intx_q;

  // Port reset and containment take effect in the cycle they are seen. A port
  // in fc_init2 is still blocked toward the other inputs, but a tlp received
  // then is taken, because the one whose good lcrc ends fc_init2 reaches the
  // ingress before dl_active.
  assign port_off = (contain.blocked[PORT] && !fc_init2) || contain.contained[PORT] ||
      cfg.hot_reset;
  assign rx.ready = 1'b1;

  // receive stage
  assign rx_take = rx.valid && !port_off && (rx.sop || in_tlp_q);
  assign rx_index = rx.sop ? '0 : index_q;

  always_ff @(posedge clk) begin
    if (!rst_n || port_off) begin
      in_tlp_q  <= 1'b0;
      index_q   <= '0;
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= rx_take;
      if (rx_take) begin
        in_tlp_q <= !rx.eop;
        index_q  <= (rx_index == '1) ? rx_index : rx_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_take) begin
      a_data_q   <= rx.data;
      a_sop_q    <= rx.sop;
      a_eop_q    <= rx.eop;
      a_nbytes_q <= rx.nbytes;
      a_good_q   <= rx.good;
      a_index_q  <= rx_index;
      if (rx.sop) a_info_q <= decode(rx.data, cfg.mps);
    end
  end

  // routing stage
  wk_tl_ingress_route u_route (
      .clk(clk),
      .load_first(rx_take && rx.sop),
      .hdr(rx.data),
      .load_second(a_valid_q && a_sop_q),
      .mem_base(mem_base),
      .mem_limit(mem_limit),
      .pref_base(pref_base),
      .pref_limit(pref_limit),
      .sec_bus(sec_bus),
      .sub_bus(sub_bus),
      .mem_enable(mem_enable),
      .window_claim(window_claim),
      .bus_claim(bus_claim),
      .requester_zero(requester_zero)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || port_off) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_data_q   <= a_data_q;
      b_sop_q    <= a_sop_q;
      b_eop_q    <= a_eop_q;
      b_nbytes_q <= a_nbytes_q;
      b_good_q   <= a_good_q;
      b_index_q  <= a_index_q;
      if (a_sop_q) b_info_q <= a_info_q;
    end
  end

  // verdict on the first beat
  logic        digest_data;
  logic [10:0] digest_length;
  // verilator lint_off UNUSEDSIGNAL
  // only the data bit of fmt is needed here
  logic [ 2:0] first_fmt;
  // verilator lint_on UNUSEDSIGNAL

  assign first_fmt = tlp_fmt(b_data_q);
  assign digest_data = tlp_td(
      b_data_q
  ) && first_fmt[1] && (b_info_q.kind.is_mem || b_info_q.kind.is_cpl);
  assign digest_length = (tlp_length(b_data_q) == '0) ? 11'd1024 : {1'b0, tlp_length(b_data_q)};
  assign window_dest = lowest(window_claim);
  assign bus_dest = lowest(bus_claim);
  assign code = tlp_msg_code(b_data_q);
  assign msg_route = b_data_q[2:0];

  always_comb begin
    first_verdict = VERDICT_FORWARD;
    first_action = ACTION_DROP;
    first_dest = PORT_W'(HOST_PORT);

    if (b_info_q.tlp.bad_format || b_info_q.kind.header_malformed) begin
      first_verdict = VERDICT_MALFORMED;
    end else if (b_info_q.kind.is_unsupported_type) begin
      first_verdict = VERDICT_UNSUPPORTED;
    end else if (b_info_q.kind.is_mem) begin
      first_dest = window_dest;
      if (window_dest == PORT_W'(PORT) || !cfg.bus_master) first_verdict = VERDICT_UNSUPPORTED;
    end else if (b_info_q.kind.is_cpl) begin
      first_dest = requester_zero ? PORT_W'(HOST_PORT) : bus_dest;
      if (!requester_zero && (bus_dest == PORT_W'(PORT) || bus_dest == PORT_W'(HOST_PORT))) begin
        first_verdict = VERDICT_UNEXPECTED;
      end
    end else if (b_info_q.kind.is_cpl_locked) begin
      first_verdict = VERDICT_UNEXPECTED;
    end else begin
      // messages that find no peer terminate here
      first_verdict = VERDICT_TERMINATE;
      if (msg_route == MSG_ROUTE_ADDR) begin
        first_dest = window_dest;
        if (window_dest == PORT_W'(PORT)) first_verdict = VERDICT_UNSUPPORTED;
        else if (window_dest != PORT_W'(HOST_PORT)) first_verdict = VERDICT_FORWARD;
      end else if (msg_route == MSG_ROUTE_ID) begin
        first_dest = bus_dest;
        if (bus_dest != PORT_W'(PORT) && bus_dest != PORT_W'(HOST_PORT)) begin
          first_verdict = VERDICT_FORWARD;
        end
      end else if (msg_route == MSG_ROUTE_BCAST) begin
        first_verdict = VERDICT_UNSUPPORTED;
      end

      if (first_verdict == VERDICT_TERMINATE) begin
        if (code[7:3] == MSG_ASSERT_INTA[7:3]) begin
          first_action = code[2] ? ACTION_DEASSERT : ACTION_ASSERT;
        end else if (code == MSG_ERR_COR) begin
          first_action = ACTION_ERR_COR;
        end else if (code == MSG_ERR_NONFATAL) begin
          first_action = ACTION_ERR_NONFATAL;
        end else if (code == MSG_ERR_FATAL || code == MSG_ERR_FATAL_ALT) begin
          first_action = ACTION_ERR_FATAL;
        end else if (code != MSG_PM_PME && code != MSG_PME_TO_ACK && code != MSG_PME_TO_ACK_ALT &&
                     code != MSG_VENDOR_TYPE1) begin
          first_verdict = VERDICT_UNSUPPORTED;
        end
      end
    end

    // A write or completion with a digest that its egress would have to cut
    // is malformed there, because its pieces could not keep the ecrc.
    if (first_verdict == VERDICT_FORWARD && digest_data && first_dest < PORT_W'(NUM_ROOT_PORTS) &&
        digest_length > (11'd32 << port_mps[first_dest[2:0]])) begin
      first_verdict = VERDICT_MALFORMED;
    end

    // poisoned writes and requests do not reach the host
    if (first_verdict == VERDICT_FORWARD && b_info_q.tlp.poisoned &&
        b_info_q.tlp.cls != CLS_CPL && first_dest == PORT_W'(HOST_PORT)) begin
      first_verdict = VERDICT_POISONED;
    end

    first_meta.dest = first_dest;
    first_meta.cls = b_info_q.tlp.cls;
    first_meta.ro = tlp_ro(b_data_q);
    first_meta.ido = tlp_ido(b_data_q);
    first_meta.relaxed_cpl = b_info_q.kind.relaxed_cpl;
    first_meta.order_id = tlp_requester_id(b_data_q);
    first_meta.split = MPS_128;
    first_meta.poisoned = b_info_q.tlp.poisoned;
    first_meta.src = PORT_W'(PORT);
  end

  // credit ledger
  wk_tl_ingress_credit #(
      .UPDATE_WAIT(UPDATE_WAIT),
      .REFRESH_CYCLES(REFRESH_CYCLES)
  ) u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .port_off(port_off),
      .credit_ret(credit_ret),
      .fc(fc),
      .check_cls(b_info_q.tlp.cls),
      .check_data(b_info_q.tlp.data_credits),
      .check_overflow(check_overflow),
      .settle_valid(settle_valid),
      .settle_cls(info.cls),
      .settle_data(info.data_credits),
      .settle_hold_hdr(settle_hold_hdr),
      .settle_hold_data(settle_hold_data)
  );

  // state of the tlp at the verdict stage
  assign info = b_sop_q ? b_info_q.tlp : c_info_q;
  assign hdr = b_sop_q ? b_data_q : c_hdr_q;
  assign verdict = b_sop_q ? first_verdict : c_verdict_q;
  assign action = b_sop_q ? first_action : c_action_q;
  assign overflow = b_sop_q ? (check_overflow && !b_info_q.tlp.bad_format) : c_overflow_q;
  assign meta = b_sop_q ? first_meta : c_meta_q;
  assign forward = b_sop_q ? (first_verdict == VERDICT_FORWARD && !overflow) :
      (c_forward_q && !c_drop_q);
  assign intx_index = hdr[57:56];
  assign overrun = !b_sop_q && c_overrun_q;
  assign last_beat = b_index_q == info.last_index;
  assign length_ok = !overrun && last_beat && b_nbytes_q == info.last_nbytes;

  // outcome at the last beat
  always_comb begin
    settle_valid = 1'b0;
    settle_hold_hdr = 1'b0;
    settle_hold_data = 1'b0;
    events = '0;
    with_header = 1'b1;
    dropped = 1'b0;
    send_ur = 1'b0;
    intx_next = intx_q;

    if (b_valid_q && b_eop_q && b_good_q && !port_off) begin
      if (info.bad_format) begin
        events[ERR_MALFORMED] = 1'b1;
      end else if (overflow) begin
        events[ERR_RCV_OVERFLOW] = 1'b1;
      end else begin
        settle_valid = 1'b1;
        if (verdict == VERDICT_MALFORMED || !length_ok) begin
          events[ERR_MALFORMED] = 1'b1;
        end else begin
          unique case (verdict)
            VERDICT_FORWARD: begin
              settle_hold_hdr = 1'b1;
              settle_hold_data = 1'b1;
              events[ERR_POISONED] = info.poisoned;
            end
            VERDICT_POISONED: begin
              events[ERR_POISONED] = 1'b1;
              send_ur = info.cls == CLS_NP;
            end
            VERDICT_UNSUPPORTED: begin
              events[ERR_UNSUPPORTED] = 1'b1;
              send_ur = info.cls == CLS_NP;
            end
            VERDICT_UNEXPECTED: events[ERR_UNEXPECTED_CPL] = 1'b1;
            VERDICT_TERMINATE: begin
              with_header = 1'b0;
              unique case (action)
                ACTION_ASSERT: intx_next[intx_index] = 1'b1;
                ACTION_DEASSERT: intx_next[intx_index] = 1'b0;
                ACTION_ERR_COR: events[ERR_MSG_COR] = 1'b1;
                ACTION_ERR_NONFATAL: events[ERR_MSG_NONFATAL] = 1'b1;
                ACTION_ERR_FATAL: events[ERR_MSG_FATAL] = 1'b1;
                default: dropped = 1'b1;
              endcase
            end
            default: ;
          endcase

          // the ur completion takes the request's place in the non-posted pool
          settle_hold_hdr = settle_hold_hdr || send_ur;
        end
      end
    end
  end

  // beat toward the store
  always_comb begin
    out_valid = 1'b0;
    out_data = b_data_q;
    out_sop = b_sop_q;
    out_eop = b_eop_q;
    out_nbytes = b_nbytes_q;
    out_good = 1'b0;
    out_meta = meta;

    if (port_off) begin
      // close a tlp already open in the store so that its cells are released
      if (c_open_q) begin
        out_valid = 1'b1;
        out_data = '0;
        out_sop = 1'b0;
        out_eop = 1'b1;
        out_nbytes = NBYTES_W'(BEAT_BYTES);
      end
    end else if (send_ur) begin
      out_valid = 1'b1;
      out_data = ur_completion(hdr, tlp_ido(hdr) && cfg.ido_cpl_en, info.ur_byte_count,
                               info.ur_lower_address);
      out_sop = 1'b1;
      out_eop = 1'b1;
      out_nbytes = CPL_BYTES;
      out_good = 1'b1;
      out_meta.dest = PORT_W'(PORT);
      out_meta.cls = CLS_CPL;
      out_meta.ido = tlp_ido(hdr) && cfg.ido_cpl_en;
      out_meta.relaxed_cpl = info.ur_relaxed;
      out_meta.order_id = PORT_ID;
      out_meta.poisoned = 1'b0;
    end else if (b_valid_q && forward) begin
      out_valid = 1'b1;
      if (b_eop_q) begin
        out_good = b_good_q && length_ok;
      end else if (last_beat) begin
        // the tlp runs past its length field, so it is cut here and rejected
        out_eop = 1'b1;
        out_nbytes = NBYTES_W'(BEAT_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      events_q    <= '0;
      dropped_q   <= 1'b0;
      intx_q      <= '0;
      c_open_q    <= 1'b0;
      c_drop_q    <= 1'b0;
      c_overrun_q <= 1'b0;
      c_forward_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid;
      events_q    <= events;
      dropped_q   <= dropped;
      intx_q      <= port_off ? '0 : intx_next;

      if (port_off) begin
        c_open_q    <= 1'b0;
        c_drop_q    <= 1'b0;
        c_overrun_q <= 1'b0;
        c_forward_q <= 1'b0;
      end else if (b_valid_q) begin
        if (out_valid && out_sop && !out_eop) c_open_q <= 1'b1;
        else if (out_valid && out_eop) c_open_q <= 1'b0;
        c_forward_q <= forward;
        c_drop_q    <= (!b_sop_q && c_drop_q) || (forward && !b_eop_q && last_beat);
        c_overrun_q <= overrun || (!b_eop_q && last_beat);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data_q    <= out_data;
    out_sop_q     <= out_sop;
    out_eop_q     <= out_eop;
    out_nbytes_q  <= out_nbytes;
    out_good_q    <= out_good;
    out_meta_q    <= out_meta;
    with_header_q <= with_header;
    err_hdr_q     <= hdr;
    if (b_valid_q && b_sop_q) begin
      c_info_q     <= b_info_q.tlp;
      c_hdr_q      <= b_data_q;
      c_verdict_q  <= first_verdict;
      c_action_q   <= first_action;
      c_overflow_q <= overflow;
      c_meta_q     <= first_meta;
    end
  end

  assign tlp_out.valid   = out_valid_q;
  assign tlp_out.data    = out_data_q;
  assign tlp_out.sop     = out_sop_q;
  assign tlp_out.eop     = out_eop_q;
  assign tlp_out.nbytes  = out_nbytes_q;
  assign tlp_out.good    = out_good_q;
  assign tlp_out.nullify = 1'b0;
  assign tlp_out.meta    = out_meta_q;

  assign err.event_pulse = events_q;
  assign err.hdr_valid   = events_q != '0 && with_header_q;
  assign err.hdr         = err_hdr_q;

  assign intx            = intx_q;
  assign msg_dropped     = dropped_q;

endmodule
