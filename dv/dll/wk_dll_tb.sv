module wk_dll_tb;
  import wk_pkg::*;
  import wk_link_pkg::*;

  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int IDLE_TIMEOUT = 200_000;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES))
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

  // link boundary
  logic                     link_up;
  wk_rate_e                 link_rate;
  wk_width_e                link_width;
  logic                     link_disable;
  logic                     link_retrain;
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

  // partner side of the physical layer
  logic                     partner_link_up;
  logic                     p_rx_valid;
  logic      [  BEAT_W-1:0] p_rx_data;
  logic                     p_rx_sop;
  logic                     p_rx_eop;
  wk_pkt_e                  p_rx_type;
  logic      [NBYTES_W-1:0] p_rx_nbytes;
  logic                     p_tx_valid;
  logic                     p_tx_ready;
  logic      [  BEAT_W-1:0] p_tx_data;
  logic                     p_tx_sop;
  logic                     p_tx_eop;
  wk_pkt_e                  p_tx_type;
  logic      [NBYTES_W-1:0] p_tx_nbytes;
  logic                     p_tx_nullify;

  // partner transaction layer
  logic                     ptl_tx_valid;
  logic                     ptl_tx_ready;
  logic      [  BEAT_W-1:0] ptl_tx_data;
  logic                     ptl_tx_sop;
  logic                     ptl_tx_eop;
  logic      [NBYTES_W-1:0] ptl_tx_nbytes;
  logic                     ptl_rx_valid;
  logic      [  BEAT_W-1:0] ptl_rx_data;
  logic                     ptl_rx_sop;
  logic                     ptl_rx_eop;
  logic      [NBYTES_W-1:0] ptl_rx_nbytes;
  logic                     partner_active;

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

  wk_phy_model u_phy (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_up          (link_up),
      .link_rate        (link_rate),
      .link_width       (link_width),
      .link_disable     (link_disable),
      .link_retrain     (link_retrain),
      .rx_valid         (phy_rx_valid),
      .rx_data          (phy_rx_data),
      .rx_sop           (phy_rx_sop),
      .rx_eop           (phy_rx_eop),
      .rx_type          (phy_rx_type),
      .rx_nbytes        (phy_rx_nbytes),
      .tx_valid         (tx_valid),
      .tx_ready         (tx_ready),
      .tx_data          (tx_data),
      .tx_sop           (tx_sop),
      .tx_eop           (tx_eop),
      .tx_type          (tx_type),
      .tx_nbytes        (tx_nbytes),
      .tx_nullify       (tx_nullify),
      .partner_link_up  (partner_link_up),
      .partner_rx_valid (p_rx_valid),
      .partner_rx_data  (p_rx_data),
      .partner_rx_sop   (p_rx_sop),
      .partner_rx_eop   (p_rx_eop),
      .partner_rx_type  (p_rx_type),
      .partner_rx_nbytes(p_rx_nbytes),
      .partner_tx_valid (p_tx_valid),
      .partner_tx_ready (p_tx_ready),
      .partner_tx_data  (p_tx_data),
      .partner_tx_sop   (p_tx_sop),
      .partner_tx_eop   (p_tx_eop),
      .partner_tx_type  (p_tx_type),
      .partner_tx_nbytes(p_tx_nbytes)
  );

  wk_partner_dll u_partner (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_up       (partner_link_up),
      .link_rate     (link_rate),
      .link_width    (link_width),
      .phy_tx_valid  (p_tx_valid),
      .phy_tx_ready  (p_tx_ready),
      .phy_tx_data   (p_tx_data),
      .phy_tx_sop    (p_tx_sop),
      .phy_tx_eop    (p_tx_eop),
      .phy_tx_type   (p_tx_type),
      .phy_tx_nbytes (p_tx_nbytes),
      .phy_tx_nullify(p_tx_nullify),
      .phy_rx_valid  (p_rx_valid),
      .phy_rx_data   (p_rx_data),
      .phy_rx_sop    (p_rx_sop),
      .phy_rx_eop    (p_rx_eop),
      .phy_rx_type   (p_rx_type),
      .phy_rx_nbytes (p_rx_nbytes),
      .tl_tx_valid   (ptl_tx_valid),
      .tl_tx_ready   (ptl_tx_ready),
      .tl_tx_data    (ptl_tx_data),
      .tl_tx_sop     (ptl_tx_sop),
      .tl_tx_eop     (ptl_tx_eop),
      .tl_tx_nbytes  (ptl_tx_nbytes),
      .tl_rx_valid   (ptl_rx_valid),
      .tl_rx_data    (ptl_rx_data),
      .tl_rx_sop     (ptl_rx_sop),
      .tl_rx_eop     (ptl_rx_eop),
      .tl_rx_nbytes  (ptl_rx_nbytes),
      .dl_active     (partner_active)
  );

  wk_dll #(
      .PORT(3)
  ) u_dll (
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
      .discard     (discard)
  );

  `include "wk_dll_chk_bind.svh"

  bind wk_ram_1rw wk_ram_1rw_upset #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_upset ();

  `include "wk_dll_tb_util.svh"
  `include "wk_dll_tb_tests.svh"

endmodule
