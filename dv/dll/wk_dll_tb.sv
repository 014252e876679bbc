module wk_dll_tb;
  import wk_pkg::*;
  import wk_tb_pkg::bytes_t;
  import wk_tb_pkg::DLLP_ACK;
  import wk_tb_pkg::DLLP_NAK;

  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int IDLE_TIMEOUT = 200_000;

  logic   clk;
  logic   rst_n;
  logic   block_reset;
  logic   dll_rst_n;
  longint cycle;

  initial begin
    clk         = 1'b0;
    rst_n       = 1'b0;
    block_reset = 1'b0;
    cycle       = 0;
  end

  // a block reset alone leaves the link partner models running
  assign dll_rst_n = rst_n && !block_reset;

  always #1 clk = ~clk;

  // the link partner models count time in the shared testbench package
  always @(posedge clk) begin
    cycle <= cycle + 1;
    wk_tb_pkg::cycle <= wk_tb_pkg::cycle + 1;
    wk_tb_pkg::link_log.delete();
    if (cycle > longint'(WATCHDOG_CYCLES))
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

  // link boundary
  logic                     link_up;
  wk_rate_e                 link_rate;
  wk_width_e                link_width;
  logic                     link_disable;
  logic                     link_retrain;
  logic                     fc_init2;
  logic                     phy_rx_valid;
  logic      [  BEAT_W-1:0] phy_rx_data;
  logic                     phy_rx_sop;
  logic                     phy_rx_eop;
  wk_pkt_e                  phy_rx_type;
  logic      [NBYTES_W-1:0] phy_rx_nbytes;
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

  // block side
  logic                     contained;
  logic                     flushing;

  wk_tlp_if rx_tlp ();
  wk_tlp_if tx_tlp ();
  wk_fc_if fc ();
  wk_port_cfg_if cfg ();
  wk_err_if err ();
  wk_upset_if upset ();
  wk_scrub_if scrub ();
  wk_discard_if discard ();
  wk_replay_drop_if replay_drop ();

  // link partner of root port 3, a physical layer and a data link layer model
  localparam int PORT = 3;

  wk_lp_phy u_phy (
      .port        (PORT),
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_rate   (link_rate),
      .link_width  (link_width),
      .link_disable(link_disable),
      .link_retrain(link_retrain),
      .rx_valid    (phy_rx_valid),
      .rx_data     (phy_rx_data),
      .rx_sop      (phy_rx_sop),
      .rx_eop      (phy_rx_eop),
      .rx_type     (phy_rx_type),
      .rx_nbytes   (phy_rx_nbytes),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .tx_data     (tx_data),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_type     (tx_type),
      .tx_nbytes   (tx_nbytes),
      .tx_nullify  (tx_nullify)
  );

  wk_lp_dll u_partner (
      .port (PORT),
      .clk  (clk),
      .rst_n(rst_n)
  );

  wk_dll #(
      .PORT(PORT)
  ) u_dll (
      .clk         (clk),
      .rst_n       (dll_rst_n),
      .link_up     (link_up),
      .link_rate   (link_rate),
      .link_width  (link_width),
      .link_disable(link_disable),
      .link_retrain(link_retrain),
      .fc_init2    (fc_init2),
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
      .tx_nullify  (tx_nullify),
      .rx_tlp      (rx_tlp),
      .tx_tlp      (tx_tlp),
      .fc          (fc),
      .cfg         (cfg),
      .contained   (contained),
      .flushing    (flushing),
      .err         (err),
      .upset       (upset),
      .scrub       (scrub),
      .discard     (discard),
      .replay_drop (replay_drop)
  );

  `include "wk_dll_chk_bind.svh"

  bind wk_ram_1rw wk_ram_1rw_upset #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_upset ();

  `include "wk_dll_tb_util.svh"
  `include "wk_dll_tb_tests.svh"

endmodule
