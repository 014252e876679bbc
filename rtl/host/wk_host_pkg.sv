package wk_host_pkg;
  import wk_pkg::*;

  // host bridge identity, bus 0 device 0 function 0
  localparam logic [15:0] HOST_BRIDGE_ID = 16'h0000;

  // read slots and write response entries
  localparam int SLOTS = NUM_TAGS;
  localparam int SLOT_W = TAG_INDEX_W;
  localparam int BENTRIES = 16;
  localparam int BENTRY_W = 4;

  // read buffer, 32-byte words
  localparam int RDBUF_ADDR_W = 9;
  localparam int RDBUF_DATA_W = 2 * BEAT_W;
  localparam int WORDS_W = 8;

  // beats of one axi burst, 1 to 256
  localparam int BEATS_W = 9;

  // byte counts up to 4096 without the pcie wrap
  localparam int BYTES_W = 13;

  // manager axi ids, one per input for writes and 16 plus the input for reads
  localparam logic [AXI_MGR_ID_W-1:0] MGR_READ_ID = AXI_MGR_ID_W'(16);
  localparam int MGR_WRITE_DEPTH = 16;
  localparam int ORDER_HASHES = 4;
  localparam int ORDER_SEQ_W = 8;

  // dma read-data buffer of 32-byte words, and the reads staged in it
  localparam int DMABUF_ADDR_W = 9;
  localparam int DMABUF_DATA_W = 2 * BEAT_W;
  localparam int DMABUF_FREE_W = DMABUF_ADDR_W + 1;
  localparam int DMA_SLOTS = 32;
  localparam int DMA_SLOT_W = 5;

  // an inbound read as its first burst issues on ar
  typedef struct packed {
    logic [11:0]        addr;
    logic [3:0]         first_be;
    logic [3:0]         last_be;
    logic [LEN_W:0]     dwords;
    logic [15:0]        requester_id;
    logic [7:0]         tag;
    logic               ro;
    logic               ido;
    logic [PORT_W-1:0]  port;
    logic               ur;
    logic [BEATS_W-1:0] beats;
  } wk_dma_plan_t;

  // one completion toward the host input
  typedef struct packed {
    logic [2:0]              status;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [6:0]              lower_addr;
    logic [7:0]              dwords;
    logic [1:0]              lane;
    logic [5:0]              chunks;
    logic [15:0]             requester_id;
    logic [7:0]              tag;
    logic                    ro;
    logic                    ido;
    logic [PORT_W-1:0]       port;
    wk_mps_e                 split;
    logic                    stale;
  } wk_dma_desc_t;

  // the buffer beats that one completion carries
  typedef struct packed {
    logic [DMA_SLOT_W-1:0]    slot;
    logic                     final_job;
    logic [DMABUF_ADDR_W-1:0] word;
    logic                     half;
    logic [5:0]               beats;
  } wk_dma_job_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // subordinate address decode
  typedef enum logic [2:0] {
    DEC_NONE   = 3'd0,
    DEC_MEM    = 3'd1,
    DEC_CFG    = 3'd2,
    DEC_CFG_UR = 3'd3,
    DEC_LOCAL  = 3'd4,
    DEC_REG    = 3'd5,
    DEC_CFG_NONE = 3'd6
  } wk_host_target_e;

  typedef struct packed {
    wk_host_target_e   target;
    logic [PORT_W-1:0] port;
    logic              type1;
    logic              blocked;
    logic              ido;
  } wk_host_dec_t;

  // one beat of a cpu request toward the host input
  typedef struct packed {
    logic [BEAT_W-1:0]       data;
    logic                    sop;
    logic                    eop;
    logic [NBYTES_W-1:0]     nbytes;
    wk_tlp_meta_t            meta;
    logic                    need_tag;
    logic                    cfg;
    logic                    write;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [6:0]              lower_addr;
    logic [7:0]              ctx;
  } wk_host_req_t;

  // slot fields read by the completion and playback paths
  typedef struct packed {
    logic [AXI_SUB_ID_W-1:0] id;
    logic [BEATS_W-1:0]      nbeats;
    logic                    rlast_en;
    logic                    buffered;
    logic                    wrap;
    logic [3:0]              wrap_start;
    logic                    narrow;
    logic [2:0]              size;
    logic [11:0]             addr;
    logic                    half0;
    logic [RDBUF_ADDR_W-1:0] base;
    logic [BYTES_W-1:0]      total;
    logic [3:0]              start_low;
    logic                    replicate;
    logic [1:0]              resp;
    logic                    error;
    logic [BEATS_W-1:0]      sent;
  } wk_host_slot_t;

  // four dwords starting at dword shift of a two-beat window, low beat first
  function automatic logic [BEAT_W-1:0] dw_window(input logic [2*BEAT_W-1:0] pair,
                                                  input logic [2:0] shift);
    case (shift)
      3'd0: return pair[BEAT_W-1:0];
      3'd1: return pair[BEAT_W+31:32];
      3'd2: return pair[BEAT_W+63:64];
      3'd3: return pair[BEAT_W+95:96];
      default: return pair[2*BEAT_W-1:BEAT_W];
    endcase
  endfunction

  // 16-byte data credits of a payload in dwords, 0 meaning 1024
  function automatic logic [DATA_CREDIT_W-1:0] data_credits(input logic [LEN_W-1:0] length);
    logic [LEN_W:0] dwords;
    dwords = (length == '0) ? (LEN_W + 1)'(1024) : {1'b0, length};
    return DATA_CREDIT_W'((dwords + (LEN_W + 1)'(3)) >> 2);
  endfunction

  // valid bytes of the end beat of a tlp of this many dwords
  function automatic logic [NBYTES_W-1:0] end_bytes(input logic [1:0] dwords);
    return (dwords == 2'd0) ? NBYTES_W'(16) : NBYTES_W'({dwords, 2'b00});
  endfunction

  // first dword of a header
  function automatic logic [31:0] hdr_dw0(input logic [2:0] fmt, input logic [4:0] kind,
                                          input logic ro, input logic ido,
                                          input logic [LEN_W-1:0] length);
    logic [31:0] dw;
    dw = '0;
    dw[7:5] = fmt;
    dw[4:0] = kind;
    dw[10] = ido;
    dw[21] = ro;
    dw[17:16] = length[9:8];
    dw[31:24] = length[7:0];
    return dw;
  endfunction

  // a big-endian field of up to four bytes as it is placed in a header dword
  function automatic logic [31:0] be32(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic logic [31:0] be16_pair(input logic [15:0] high, input logic [15:0] low);
    return be32({high, low});
  endfunction

  // memory request header, 3 or 4 dwords by address
  function automatic logic [BEAT_W-1:0] mem_request_hdr(
      input logic write, input logic ido, input logic [63:2] addr, input logic [LEN_W-1:0] length,
      input logic [3:0] first_be, input logic [3:0] last_be);
    logic [BEAT_W-1:0] hdr;
    logic wide;
    wide = addr[63:32] != '0;
    hdr = '0;
    hdr[31:0] = hdr_dw0({1'b0, write, wide}, TYPE_MEM, 1'b0, ido, length);
    hdr[63:32] = be32({HOST_BRIDGE_ID, 8'h00, last_be, first_be});
    if (wide) begin
      hdr[95:64]  = be32(addr[63:32]);
      hdr[127:96] = be32({addr[31:2], 2'b00});
    end else begin
      hdr[95:64] = be32({addr[31:2], 2'b00});
    end
    return hdr;
  endfunction

  // configuration request header, taken from the ecam offset
  function automatic logic [BEAT_W-1:0] cfg_request_hdr(
      input logic write, input logic type1, input logic [27:2] offset, input logic [3:0] first_be);
    logic [BEAT_W-1:0] hdr;
    hdr = '0;
    hdr[31:0] = hdr_dw0({1'b0, write, 1'b0}, type1 ? TYPE_CFG1 : TYPE_CFG0, 1'b0, 1'b0, LEN_W'(1));
    hdr[63:32] = be32({HOST_BRIDGE_ID, 8'h00, 4'h0, first_be});
    hdr[95:64] = be32({offset[27:12], 4'h0, offset[11:2], 2'b00});
    return hdr;
  endfunction

  // completion header, without data when length is zero
  function automatic logic [BEAT_W-1:0] cpl_hdr(
      input logic [2:0] status, input logic [BYTE_COUNT_W-1:0] byte_count,
      input logic [15:0] requester_id, input logic [7:0] tag, input logic [6:0] lower_addr,
      input logic ro, input logic ido, input logic [LEN_W-1:0] length);
    logic [BEAT_W-1:0] hdr;
    logic with_data;
    with_data = length != '0;
    hdr = '0;
    hdr[31:0] = hdr_dw0(with_data ? FMT_3DW_DATA : FMT_3DW_NODATA, TYPE_CPL, ro, ido, length);
    hdr[63:32] = be32({HOST_BRIDGE_ID, status, 1'b0, byte_count});
    hdr[95:64] = be32({requester_id, tag, 1'b0, lower_addr});
    return hdr;
  endfunction

  // sideband of a tlp that enters the host input
  function automatic wk_tlp_meta_t host_meta(input logic [PORT_W-1:0] dest, input wk_class_e cls,
                                             input logic ro, input logic ido, input wk_mps_e split);
    wk_tlp_meta_t meta;
    meta = '0;
    meta.dest = dest;
    meta.cls = cls;
    meta.ro = ro;
    meta.ido = ido;
    meta.order_id = HOST_BRIDGE_ID;
    meta.split = split;
    return meta;
  endfunction

  // disabled bytes below the first and above the last enabled byte of a dword
  function automatic logic [1:0] low_skip(input logic [3:0] be);
    casez (be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] high_skip(input logic [3:0] be);
    casez (be)
      4'b1???: return 2'd0;
      4'b01??: return 2'd1;
      4'b001?: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // lowest run of consecutive set bits
  function automatic logic [3:0] low_run(input logic [3:0] strobes);
    logic [3:0] run;
    run = '0;
    for (int k = 0; k < 4; k++) begin
      run[k] = strobes[k] && (k == 0 || run[k-1] || (strobes & ((4'd1 << k) - 4'd1)) == '0);
    end
    return run;
  endfunction

  // order hash of a pcie id
  function automatic logic [1:0] order_hash(input logic [15:0] id);
    logic [1:0] hash;
    hash = '0;
    for (int pair = 0; pair < 8; pair++) hash = hash ^ id[2*pair+:2];
    return hash;
  endfunction

endpackage
