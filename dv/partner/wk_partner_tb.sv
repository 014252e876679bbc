module wk_partner_tb;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;

  localparam int PORT = 2;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int ACK_CYCLES = 16;
  localparam int UPDATE_CYCLES = 64;
  localparam int FC_INIT_CYCLES = 128;
  localparam int REPLAY_CYCLES = 3000;
  // the bound of the link data held behind the receive stream
  localparam int RX_HOLD_BYTES = 384;
  localparam logic [63:0] BAR0 = 64'h0000_0000_9000_0000;
  localparam int BAR0_BYTES = 65536;
  localparam logic [15:0] BLOCK_ID = 16'h0000;

  logic  clk;
  logic  rst_n;
  string test_name;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    create_link_models();
  end

  always #1 clk = ~clk;

  // the models count time in the shared testbench package
  always @(posedge clk) begin
    wk_tb_pkg::cycle <= wk_tb_pkg::cycle + 1;
    wk_tb_pkg::link_log.delete();
    if (wk_tb_pkg::cycle > longint'(WATCHDOG_CYCLES))
      $fatal(1, "TEST FAILED: %0s, watchdog at cycle %0d", test_name, wk_tb_pkg::cycle);
  end

  // link boundary, with this bench in the root port's seat
  logic                     link_up;
  wk_rate_e                 link_rate;
  wk_width_e                link_width;
  logic                     link_disable;
  logic                     link_retrain;
  logic                     rx_valid;
  logic      [  BEAT_W-1:0] rx_data;
  logic                     rx_sop;
  logic                     rx_eop;
  wk_pkt_e                  rx_type;
  logic      [NBYTES_W-1:0] rx_nbytes;
  logic                     tx_valid;
  logic                     tx_ready;
  logic      [  BEAT_W-1:0] tx_data;
  logic                     tx_sop;
  logic                     tx_eop;
  wk_pkt_e                  tx_type;
  logic      [NBYTES_W-1:0] tx_nbytes;
  logic                     tx_nullify;

  wk_lp_phy u_phy (
      .port        (PORT),
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_rate   (link_rate),
      .link_width  (link_width),
      .link_disable(link_disable),
      .link_retrain(link_retrain),
      .rx_valid    (rx_valid),
      .rx_data     (rx_data),
      .rx_sop      (rx_sop),
      .rx_eop      (rx_eop),
      .rx_type     (rx_type),
      .rx_nbytes   (rx_nbytes),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .tx_data     (tx_data),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_type     (tx_type),
      .tx_nbytes   (tx_nbytes),
      .tx_nullify  (tx_nullify)
  );

  wk_lp_dll u_dll (
      .port (PORT),
      .clk  (clk),
      .rst_n(rst_n)
  );

  wk_lp_endpoint u_endpoint (
      .port (PORT),
      .clk  (clk),
      .rst_n(rst_n)
  );

  // reference crcs, bit-serial as the Base Specification defines them
  function automatic logic [31:0] ref_lcrc(const ref bytes_t bytes, input int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      for (int k = 0; k < 8; k++) begin
        crc = (crc[0] ^ bytes[i][k]) ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] ref_dllp_crc(const ref bytes_t bytes);
    logic [15:0] crc = 16'hFFFF;
    for (int i = 0; i < 4; i++) begin
      for (int k = 0; k < 8; k++) begin
        crc = (crc[0] ^ bytes[i][k]) ? (crc >> 1) ^ 16'hD008 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic int seq_distance(int from, int to);
    return ((to - from) % SEQ_SPACE + SEQ_SPACE) % SEQ_SPACE;
  endfunction

  function automatic int class_of(const ref bytes_t tlp);
    if (tlp[0][4:3] == 2'b10) return 0;
    if (tlp[0][4:1] == 4'b0101) return 2;
    if (tlp[0][4:0] == TYPE_MEM && tlp[0][6]) return 0;
    return 1;
  endfunction

  function automatic int data_credits_of(const ref bytes_t tlp);
    int length = int'({tlp[2][1:0], tlp[3]});
    if (!tlp[0][6]) return 0;
    return ((length == 0 ? 1024 : length) + 3) / 4;
  endfunction

  `include "wk_partner_tb_block.svh"
  `include "wk_partner_tb_tests.svh"

endmodule
