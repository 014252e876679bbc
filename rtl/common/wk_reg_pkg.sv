package wk_reg_pkg;
  import wk_pkg::*;

  // error class groups, by bit of wk_err_e
  localparam logic [NUM_ERR-1:0] ERR_VALID_MASK = 24'h3F_FF3F;
  localparam logic [NUM_ERR-1:0] ERR_UNCORRECTABLE_MASK = ERR_VALID_MASK & ~ERR_CORRECTABLE_MASK;
  localparam logic [NUM_ERR-1:0] ERR_HEADER_MASK = 24'h03_E400;
  localparam logic [NUM_ERR-1:0] ERR_MESSAGE_MASK = 24'h30_0020;
  localparam logic [NUM_ERR-1:0] ERR_SEVERITY_RESET = 24'h2D_8B00;
  localparam logic [NUM_ERR-1:0] ERR_CONTAIN_RESET = 24'h2D_8900;

  // error reporting kinds, the bit order of device status and root control
  localparam int NUM_KINDS = 3;
  localparam int KIND_COR = 0;
  localparam int KIND_NONFATAL = 1;
  localparam int KIND_FATAL = 2;
  localparam int DEVSTA_UR = 3;
  localparam int DEVSTA_W = 4;

  // containment status and header log
  localparam int REASON_W = 5;
  localparam logic [REASON_W-1:0] REASON_TRIGGER = 5'h1F;
  localparam int HDR_LOG_DWORDS = 4;

  // discard counters of a root port, in register order from DISCARD_POSTED
  localparam int NUM_DISCARD_KINDS = 6;

  typedef enum logic [2:0] {
    DISCARD_POSTED      = 3'd0,
    DISCARD_NONPOSTED   = 3'd1,
    DISCARD_COMPLETION  = 3'd2,
    DISCARD_REPLAY      = 3'd3,
    DISCARD_UNCORR      = 3'd4,
    DISCARD_MSG_DROPPED = 3'd5
  } wk_discard_e;

  localparam int COUNT_W = 32;

  // scheduler counter increments
  localparam int SCHED_GRANT_W = PORT_W;
  localparam int SCHED_WEIGHT_SUM_W = WEIGHT_W + PORT_W;
  localparam int SCHED_CLAIM_W = 5;

  // host discards or uncorrectable losses in one cycle, from the bridge, input 8 and the outputs
  localparam int HOST_DISCARD_W = 4;

  // peer table entries aged out in one cycle, one per root port
  localparam int PEER_AGED_W = 4;

  // stale manager responses, dropped reads and dropped completions in one cycle
  localparam int HOST_STALE_W = 3;

endpackage
