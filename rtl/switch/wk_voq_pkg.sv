package wk_voq_pkg;
  import wk_pkg::*;

  // sub-queues, one per voq and class
  localparam int NUM_SQ = NUM_PORTS * NUM_CLASSES;
  localparam int SQ_W = 5;

  // ordering stamps and ido hash
  localparam int STAMP_W = 12;
  localparam int HASH_W = 3;
  localparam int NUM_HASH = 2 ** HASH_W;

  // credit need per split size
  localparam int NUM_MPS = 3;
  localparam int NEED_HDR_W = 3;
  localparam int NEED_DATA_W = 6;
  localparam int CELLS_W = 4;
  localparam int TLPS_W = 3;

  // pieces of one split tlp, and the cells they take at most (a 512-byte
  // write with a four-dword header cut at mps 128 four bytes past a boundary)
  localparam int MAX_PIECES = 5;
  localparam int PIECE_INDEX_W = 3;
  localparam int SPLIT_CELLS = 13;

  // store memories
  localparam int LINK_W = 64;
  localparam int DESC_W = 128;
  localparam int FREE_WORD_CELLS = 4;
  localparam int FREE_WORDS = VOQ_CELLS / FREE_WORD_CELLS;
  localparam int FREE_WORD_W = 64;
  localparam int STACK_CELLS = 16;
  localparam int BANK_W = 2 * BEAT_W;

  localparam int BEAT_INDEX_W = 6;

  // the ordering tag is the posted stamp of a non-posted or completion unit,
  // and the id hashes of the posted tlps in a posted unit
  typedef union packed {
    logic [STAMP_W-1:0]                stamp;
    logic [CELL_BEATS-1:0][HASH_W-1:0] posted_hash;
  } wk_order_tag_t;

  // A sub-queue holds units. A unit is one tlp of five beats or more in cells
  // of its own, or one cell of whole small tlps.
  typedef struct packed {
    logic [VOQ_CELL_W-1:0]               first;
    logic [VOQ_CELL_W-1:0]               last;
    logic [CELLS_W-1:0]                  cells;
    logic [CELL_BEATS-1:0]               beat_valid;
    logic [CELL_BEATS-1:0]               beat_sop;
    logic [CELL_BEATS-1:0]               beat_eop;
    logic [CELL_BEATS-1:0][3:0]          beat_bytes;
    wk_order_tag_t                       tag;
    logic [STAMP_W-1:0]                  arrival;
    logic                                relax;
    logic                                ido;
    logic [HASH_W-1:0]                   hash;
    logic [NUM_MPS-1:0][NEED_HDR_W-1:0]  need_hdr;
    logic [NUM_MPS-1:0][NEED_DATA_W-1:0] need_data;
    logic [NUM_MPS-1:0]                  short_rcb;
    wk_class_e                           ret_cls;
    logic [TLPS_W-1:0]                   tlps;
    logic [TLPS_W-1:0]                   ret_hdr;
    logic [NEED_DATA_W-1:0]              ret_data;
  } wk_unit_t;

  localparam int UNIT_W = $bits(wk_unit_t);

  // head summary that the ordering engine reads, pair when two cells of the unit are left
  typedef struct packed {
    logic                                valid;
    logic                                cont;
    logic                                pair;
    logic [STAMP_W-1:0]                  stamp;
    logic [STAMP_W-1:0]                  arrival;
    logic                                relax;
    logic                                ido;
    logic [HASH_W-1:0]                   hash;
    logic [NUM_MPS-1:0][NEED_HDR_W-1:0]  need_hdr;
    logic [NUM_MPS-1:0][NEED_DATA_W-1:0] need_data;
    logic [NUM_MPS-1:0]                  short_rcb;
  } wk_head_t;

  // Credit need of one tlp at every split size, and what the ingress charged.
  // A completion cut at an egress with a 64-byte completion boundary may need
  // one header credit less than with a 128-byte one (short_rcb).
  typedef struct packed {
    logic [NUM_MPS-1:0][NEED_HDR_W-1:0]  hdr;
    logic [NUM_MPS-1:0][NEED_DATA_W-1:0] data;
    logic [NUM_MPS-1:0]                  short_rcb;
    logic [NEED_DATA_W-1:0]              charged;
  } wk_tlp_need_t;

  // verdict on a tlp that reached its last beat
  typedef enum logic [1:0] {
    ACT_DROP    = 2'd0,
    ACT_DISCARD = 2'd1,
    ACT_COMMIT  = 2'd2,
    ACT_CONVERT = 2'd3
  } wk_commit_act_e;

  typedef struct packed {
    logic                       valid;
    wk_commit_act_e             act;
    logic                       diverted;
    logic                       long_tlp;
    logic [2:0]                 beats;
    logic [CELLS_W-1:0]         cells;
    logic [VOQ_CELL_W-1:0]      first;
    logic [VOQ_CELL_W-1:0]      last;
    logic [CELL_BEATS-1:0]      beat_valid;
    logic [CELL_BEATS-1:0]      beat_eop;
    logic [CELL_BEATS-1:0][3:0] beat_bytes;
    wk_tlp_meta_t               meta;
    logic                       piece;
    logic [NEED_DATA_W-1:0]     need_data;
    logic                       ret_hdr;
    logic [NEED_DATA_W-1:0]     ret_data;
  } wk_commit_t;

  // ways a head unit gives up a cell
  typedef enum logic [1:0] {
    TAKE_SEND    = 2'd0,
    TAKE_DISCARD = 2'd1,
    TAKE_MOVE    = 2'd2
  } wk_take_e;

  function automatic logic [SQ_W-1:0] sq_index(input logic [PORT_W-1:0] port, input wk_class_e cls);
    return SQ_W'(port) * SQ_W'(NUM_CLASSES) + SQ_W'(cls);
  endfunction

  function automatic logic [HASH_W-1:0] id_hash(input logic [15:0] id);
    return id[2:0] ^ id[5:3] ^ id[8:6] ^ id[11:9] ^ id[14:12] ^ {2'b00, id[15]};
  endfunction

  // A tlp in the store is never larger than the mps its egress had when it
  // was written, so its need is one header credit and its own data credits
  // at every mps.
  function automatic wk_tlp_need_t tlp_need(input logic [BEAT_W-1:0] hdr);
    wk_tlp_need_t need;
    logic [LEN_W:0] len_dw;
    logic [8:0] data_one;
    // verilator lint_off UNUSEDSIGNAL
    // header fields are read whole and used in part
    logic [2:0] fmt;
    // verilator lint_on UNUSEDSIGNAL

    fmt = tlp_fmt(hdr);
    len_dw = (tlp_length(hdr) == '0) ? 11'd1024 : {1'b0, tlp_length(hdr)};
    data_one = fmt[1] ? 9'((len_dw + 11'd3) >> 2) : 9'd0;
    need.charged = (data_one > 9'(2 ** NEED_DATA_W - 1)) ? '1 : NEED_DATA_W'(data_one);
    for (int m = 0; m < NUM_MPS; m++) begin
      need.hdr[m] = NEED_HDR_W'(1);
      need.data[m] = need.charged;
      need.short_rcb[m] = 1'b0;
    end
    return need;
  endfunction

  // unsupported request completion that replaces a request header, with ido
  // only where ido completion enable of the requester's port allows it
  function automatic logic [BEAT_W-1:0] ur_completion(
      input logic [BEAT_W-1:0] req, input logic [PORT_W-1:0] port, input logic ido_enable);
    logic [    BEAT_W-1:0] completion;
    logic [           4:0] kind;
    logic                  mem_read;
    logic                  atomic;
    logic [       LEN_W:0] len_dw;
    logic [           3:0] first_be;
    logic [           3:0] last_be;
    logic [           1:0] first_gap;
    logic [           1:0] last_gap;
    logic [           6:0] lower;
    // verilator lint_off UNUSEDSIGNAL
    // header fields are read whole and used in part, and a 4096-byte count is sent as zero
    logic [BYTE_COUNT_W:0] count;
    logic [           2:0] fmt;
    logic [          63:0] address;
    // verilator lint_on UNUSEDSIGNAL

    kind = tlp_type(req);
    fmt = tlp_fmt(req);
    address = tlp_address(req);
    mem_read = !fmt[1] && (kind == TYPE_MEM || kind == TYPE_MEM_LOCKED);
    atomic = kind == TYPE_FETCH_ADD || kind == TYPE_SWAP || kind == TYPE_CAS;
    len_dw = (tlp_length(req) == '0) ? 11'd1024 : {1'b0, tlp_length(req)};
    first_be = tlp_first_be(req);
    last_be = tlp_last_be(req);

    casez (first_be)
      4'b???1: first_gap = 2'd0;
      4'b??10: first_gap = 2'd1;
      4'b?100: first_gap = 2'd2;
      4'b1000: first_gap = 2'd3;
      default: first_gap = 2'd0;
    endcase
    casez (last_be)
      4'b1???: last_gap = 2'd0;
      4'b01??: last_gap = 2'd1;
      4'b001?: last_gap = 2'd2;
      default: last_gap = 2'd3;
    endcase

    // byte count of a one-dword read follows the byte enable span
    if (mem_read && len_dw == 11'd1) begin
      casez (first_be)
        4'b1??1: count = 13'd4;
        4'b01?1, 4'b1?10: count = 13'd3;
        4'b0011, 4'b0110, 4'b1100: count = 13'd2;
        default: count = 13'd1;
      endcase
    end else if (mem_read) begin
      count = {len_dw, 2'b00} - 13'(first_gap) - 13'(last_gap);
    end else if (atomic) begin
      count = (kind == TYPE_CAS) ? {1'b0, len_dw, 1'b0} : {len_dw, 2'b00};
    end else begin
      count = 13'd4;
    end
    lower = mem_read ? {address[6:2], first_gap} : 7'd0;

    // root port p is device p + 1 of bus 0
    completion = '0;
    completion[7:0] = {FMT_3DW_NODATA, TYPE_CPL};
    completion[15:8] = tlp_byte(req, 1) & 8'h70;
    completion[10] = tlp_ido(req) && ido_enable;
    completion[23:16] = tlp_byte(req, 2) & 8'h30;
    completion[47:40] = {5'(port) + 5'd1, 3'b000};
    completion[55:48] = {CPL_UR, 1'b0, count[11:8]};
    completion[63:56] = count[7:0];
    completion[71:64] = tlp_byte(req, 4);
    completion[79:72] = tlp_byte(req, 5);
    completion[87:80] = tlp_byte(req, 6);
    completion[95:88] = {1'b0, lower};
    return completion;
  endfunction

  localparam logic [3:0] UR_BYTES = 4'd12;

endpackage
