package wk_pkg;

  // the package serves every unit and the testbench, so no user reads all of it
  /* verilator lint_off UNUSEDPARAM */

  // ports
  localparam int NUM_ROOT_PORTS = 8;
  localparam int NUM_PORTS = 9;
  localparam int HOST_PORT = 8;
  localparam int PORT_W = 4;

  // datapath
  localparam int BEAT_W = 128;
  localparam int BEAT_BYTES = 16;
  localparam int NBYTES_W = 5;
  localparam int CELL_BEATS = 4;
  localparam int CELL_BYTES = 64;
  localparam int PHASE_W = 2;

  // crossbar lanes per port, one cell each per timeslot
  localparam int XBAR_LANES = 2;

  // beat 0 of a granted cell enters the crossbar this many cycles after grant_valid
  localparam int XBAR_SEL_DELAY = 4;

  // cell stores
  localparam int VOQ_CELLS = 512;
  localparam int VOQ_CELL_W = 9;
  localparam int POOL_CELLS = 128;
  localparam int POOL_CELL_W = 7;
  localparam int MAX_TLP_CELLS = 9;
  localparam int WEIGHT_W = 10;
  localparam int ECC_LANE_W = 64;
  localparam int ECC_CODE_W = 72;

  // tlp sizes
  localparam int MAX_PAYLOAD_BYTES = 512;
  localparam int MAX_TLP_BYTES = 532;
  localparam int LEN_W = 10;
  localparam int BYTE_COUNT_W = 12;

  // advertised credits and the store pools they fit
  localparam int ADV_PH = 64;
  localparam int ADV_PD = 320;
  localparam int ADV_NPH = 64;
  localparam int ADV_NPD = 32;
  localparam int ADV_CPLH = 64;
  localparam int ADV_CPLD = 320;
  localparam int STORE_CELLS_P = 216;
  localparam int STORE_CELLS_NP = 80;
  localparam int STORE_CELLS_CPL = 216;

  // queue memory initialization after reset
  localparam int INIT_CYCLES = 1024;

  // links held disabled after a block reset, about 21 us at 384 MHz
  localparam int LINK_RESET_CYCLES = 8192;

  // identification
  localparam logic [15:0] VENDOR_ID = 16'h1234;
  localparam logic [15:0] HOST_DEVICE_ID = 16'h5740;
  localparam logic [15:0] PORT_DEVICE_ID = 16'h5741;

  // root port p is bus 0 device p + 1, the host bridge is bus 0 device 0
  function automatic logic [15:0] port_id(input int port);
    return 16'((port + 1) << 3);
  endfunction

  // data link layer
  localparam int SEQ_W = 12;
  localparam int SEQ_SPACE = 4096;
  localparam int MAX_UNACKED = 2048;
  localparam int REPLAY_WORDS = 256;
  localparam int REPLAY_WORD_W = 8;

  // host side
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = 16;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_SUB_ID_W = 8;
  localparam int AXI_MGR_ID_W = 5;
  localparam int NUM_TAGS = 64;
  localparam int TAG_INDEX_W = 6;
  localparam int TAG_GEN_W = 2;
  localparam int TAG_W = 8;
  localparam int RDBUF_WORDS = 512;
  localparam int DMABUF_WORDS = 512;

  // address map of the axi subordinate
  localparam logic [AXI_ADDR_W-1:0] ECAM_BASE = 64'h0000_0000_E000_0000;
  localparam logic [AXI_ADDR_W-1:0] ECAM_SIZE = 64'h0000_0000_1000_0000;
  localparam logic [AXI_ADDR_W-1:0] REG_BASE = 64'h0000_0000_DFFF_0000;
  localparam logic [AXI_ADDR_W-1:0] REG_SIZE = 64'h0000_0000_0001_0000;

  // link boundary
  typedef enum logic [1:0] {
    RATE_GEN1 = 2'd0,
    RATE_GEN2 = 2'd1,
    RATE_GEN3 = 2'd2
  } wk_rate_e;

  typedef enum logic [1:0] {
    WIDTH_X1 = 2'd0,
    WIDTH_X2 = 2'd1,
    WIDTH_X4 = 2'd2
  } wk_width_e;

  typedef enum logic {
    PKT_TLP  = 1'b0,
    PKT_DLLP = 1'b1
  } wk_pkt_e;

  // traffic classes for ordering and credits
  localparam int NUM_CLASSES = 3;

  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } wk_class_e;

  // maximum payload size, also the split size carried with a tlp
  typedef enum logic [1:0] {
    MPS_128 = 2'd0,
    MPS_256 = 2'd1,
    MPS_512 = 2'd2
  } wk_mps_e;

  // credits in pcie units (header credits, 16-byte data credits)
  localparam int HDR_CREDIT_W = 8;
  localparam int DATA_CREDIT_W = 12;

  typedef struct packed {
    logic                     hdr_inf;
    logic [HDR_CREDIT_W-1:0]  hdr;
    logic                     data_inf;
    logic [DATA_CREDIT_W-1:0] data;
  } wk_credit_t;

  typedef struct packed {
    logic                     valid;
    logic                     cont;
    wk_class_e                cls;
    logic [HDR_CREDIT_W-1:0]  hdr;
    logic [DATA_CREDIT_W-1:0] data;
  } wk_need_t;

  // tlp fmt and type fields
  localparam logic [2:0] FMT_3DW_NODATA = 3'b000;
  localparam logic [2:0] FMT_4DW_NODATA = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;
  localparam logic [2:0] FMT_PREFIX = 3'b100;

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCKED = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;

  // message routing subfield (type[2:0] of a message)
  localparam logic [2:0] MSG_ROUTE_RC = 3'b000;
  localparam logic [2:0] MSG_ROUTE_ADDR = 3'b001;
  localparam logic [2:0] MSG_ROUTE_ID = 3'b010;
  localparam logic [2:0] MSG_ROUTE_BCAST = 3'b011;
  localparam logic [2:0] MSG_ROUTE_LOCAL = 3'b100;

  // message codes terminated in the root port
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_ASSERT_INTD = 8'h23;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_DEASSERT_INTD = 8'h27;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  // completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  // header field access, byte 0 of the tlp in bits [7:0] of the first beat
  // each accessor reads a few bits of the whole header beat
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] tlp_byte(input logic [BEAT_W-1:0] hdr, input int index);
    return hdr[8*index+:8];
  endfunction

  function automatic logic [2:0] tlp_fmt(input logic [BEAT_W-1:0] hdr);
    return hdr[7:5];
  endfunction

  function automatic logic [4:0] tlp_type(input logic [BEAT_W-1:0] hdr);
    return hdr[4:0];
  endfunction

  function automatic logic [2:0] tlp_tc(input logic [BEAT_W-1:0] hdr);
    return hdr[14:12];
  endfunction

  function automatic logic tlp_ido(input logic [BEAT_W-1:0] hdr);
    return hdr[10];
  endfunction

  function automatic logic tlp_td(input logic [BEAT_W-1:0] hdr);
    return hdr[23];
  endfunction

  function automatic logic tlp_ep(input logic [BEAT_W-1:0] hdr);
    return hdr[22];
  endfunction

  function automatic logic tlp_ro(input logic [BEAT_W-1:0] hdr);
    return hdr[21];
  endfunction

  function automatic logic [LEN_W-1:0] tlp_length(input logic [BEAT_W-1:0] hdr);
    return {hdr[17:16], hdr[31:24]};
  endfunction

  function automatic logic [15:0] tlp_requester_id(input logic [BEAT_W-1:0] hdr);
    return {hdr[39:32], hdr[47:40]};
  endfunction

  function automatic logic [7:0] tlp_tag(input logic [BEAT_W-1:0] hdr);
    return hdr[55:48];
  endfunction

  function automatic logic [3:0] tlp_first_be(input logic [BEAT_W-1:0] hdr);
    return hdr[59:56];
  endfunction

  function automatic logic [3:0] tlp_last_be(input logic [BEAT_W-1:0] hdr);
    return hdr[63:60];
  endfunction

  function automatic logic [7:0] tlp_msg_code(input logic [BEAT_W-1:0] hdr);
    return hdr[63:56];
  endfunction

  function automatic logic [63:0] tlp_address(input logic [BEAT_W-1:0] hdr);
    if (hdr[5]) begin
      return {
        hdr[71:64],
        hdr[79:72],
        hdr[87:80],
        hdr[95:88],
        hdr[103:96],
        hdr[111:104],
        hdr[119:112],
        hdr[127:122],
        2'b00
      };
    end
    return {32'h0, hdr[71:64], hdr[79:72], hdr[87:80], hdr[95:90], 2'b00};
  endfunction

  function automatic logic [15:0] cpl_completer_id(input logic [BEAT_W-1:0] hdr);
    return {hdr[39:32], hdr[47:40]};
  endfunction

  function automatic logic [2:0] cpl_status(input logic [BEAT_W-1:0] hdr);
    return hdr[55:53];
  endfunction

  function automatic logic [BYTE_COUNT_W-1:0] cpl_byte_count(input logic [BEAT_W-1:0] hdr);
    return {hdr[51:48], hdr[63:56]};
  endfunction

  function automatic logic [15:0] cpl_requester_id(input logic [BEAT_W-1:0] hdr);
    return {hdr[71:64], hdr[79:72]};
  endfunction

  function automatic logic [7:0] cpl_tag(input logic [BEAT_W-1:0] hdr);
    return hdr[87:80];
  endfunction

  function automatic logic [6:0] cpl_lower_address(input logic [BEAT_W-1:0] hdr);
    return hdr[94:88];
  endfunction

  function automatic logic [7:0] cfg_bus(input logic [BEAT_W-1:0] hdr);
    return hdr[71:64];
  endfunction

  function automatic logic [7:0] cfg_devfn(input logic [BEAT_W-1:0] hdr);
    return hdr[79:72];
  endfunction

  function automatic logic [9:0] cfg_register(input logic [BEAT_W-1:0] hdr);
    return {hdr[83:80], hdr[95:90]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // per-tlp sideband that travels from ingress through the switch to egress
  typedef struct packed {
    logic [PORT_W-1:0] dest;
    wk_class_e         cls;
    logic              ro;
    logic              ido;
    logic              relaxed_cpl;
    logic [15:0]       order_id;
    wk_mps_e           split;
    logic              poisoned;
    logic [PORT_W-1:0] src;
  } wk_tlp_meta_t;

  // error events, one bit each, also the bit positions of the error status register
  localparam int NUM_ERR = 24;

  typedef enum logic [4:0] {
    ERR_BAD_TLP         = 5'd0,
    ERR_BAD_DLLP        = 5'd1,
    ERR_REPLAY_ROLLOVER = 5'd2,
    ERR_REPLAY_TIMEOUT  = 5'd3,
    ERR_CORR_INTERNAL   = 5'd4,
    ERR_MSG_COR         = 5'd5,
    ERR_DL_PROTOCOL     = 5'd8,
    ERR_SURPRISE_DOWN   = 5'd9,
    ERR_POISONED        = 5'd10,
    ERR_FC_PROTOCOL     = 5'd11,
    ERR_CPL_TIMEOUT     = 5'd12,
    ERR_COMPLETER_ABORT = 5'd13,
    ERR_UNEXPECTED_CPL  = 5'd14,
    ERR_RCV_OVERFLOW    = 5'd15,
    ERR_MALFORMED       = 5'd16,
    ERR_UNSUPPORTED     = 5'd17,
    ERR_UNCORR_INTERNAL = 5'd18,
    ERR_CREDIT_STALL    = 5'd19,
    ERR_MSG_NONFATAL    = 5'd20,
    ERR_MSG_FATAL       = 5'd21
  } wk_err_e;

  localparam logic [NUM_ERR-1:0] ERR_CORRECTABLE_MASK = 24'h00_003F;

  // tmr groups that report disagreements
  localparam int NUM_UPSET_GROUPS = 8;

  typedef enum logic [2:0] {
    UPSET_NEXT_TRANSMIT_SEQ = 3'd0,
    UPSET_ACKD_SEQ          = 3'd1,
    UPSET_NEXT_RCV_SEQ      = 3'd2,
    UPSET_CONTAIN           = 3'd3,
    UPSET_PRESCALER         = 3'd4,
    UPSET_TIME_BASE         = 3'd5,
    UPSET_EXPIRY_STAMP      = 3'd6,
    UPSET_TAG_STATE         = 3'd7
  } wk_upset_e;

  // memories that report ecc events
  typedef enum logic [3:0] {
    MEM_REPLAY     = 4'd0,
    MEM_VOQ_BANK0  = 4'd1,
    MEM_VOQ_BANK1  = 4'd2,
    MEM_VOQ_FREE   = 4'd3,
    MEM_VOQ_LINK   = 4'd4,
    MEM_VOQ_DESC   = 4'd5,
    MEM_POOL_BANK0 = 4'd6,
    MEM_POOL_BANK1 = 4'd7,
    MEM_RDBUF      = 4'd8,
    MEM_DMABUF     = 4'd9
  } wk_mem_e;

  // forwarded peer requests per root port, aged in completion tracker ticks
  localparam int PEER_TABLE_ENTRIES = 32;
  localparam int PEER_AGE_W = 24;

  // containment sequence steps
  typedef enum logic [2:0] {
    CONTAIN_IDLE   = 3'd0,
    CONTAIN_STOP   = 3'd1,
    CONTAIN_FLUSH  = 3'd2,
    CONTAIN_REASM  = 3'd3,
    CONTAIN_TAGS   = 3'd4,
    CONTAIN_LOG    = 3'd5,
    CONTAIN_HELD   = 3'd6,
    CONTAIN_ANSWER = 3'd7
  } wk_contain_step_e;

  // bounds of the flush steps in cycles, from the valid rising and, before that, from the
  // port taking the step
  localparam int CONTAIN_BOUND_W = 13;
  localparam int CONTAIN_RAISE_BOUND = 128;
  localparam int CONTAIN_FLUSH_BOUND = 4096;
  localparam int CONTAIN_REASM_FORCE = 640;
  localparam int CONTAIN_REASM_BOUND = 704;
  localparam int CONTAIN_TAGS_BOUND = 256;
  localparam int CONTAIN_ANSWER_BOUND = 512;
  localparam int CONTAIN_SETTLE = 64;

  // bit of each flush step in CONTAIN_STATUS FORCED
  localparam int NUM_BOUND_STEPS = 4;
  localparam int BOUND_FLUSH = 0;
  localparam int BOUND_REASM = 1;
  localparam int BOUND_TAGS = 2;
  localparam int BOUND_ANSWER = 3;

  /* verilator lint_on UNUSEDPARAM */

endpackage
