module wk_rc_tb;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_axi_pkg::*;
  import wk_rc_test_pkg::*;
  import wk_rc_link_util_pkg::*;

  logic                                         clk;
  logic                                         rst_n;
  logic                                         partner_rst_n;
  string                                        test_name;

  // link boundary
  logic      [NUM_ROOT_PORTS-1:0]               link_up;
  wk_rate_e  [NUM_ROOT_PORTS-1:0]               link_rate;
  wk_width_e [NUM_ROOT_PORTS-1:0]               link_width;
  logic      [NUM_ROOT_PORTS-1:0]               link_disable;
  logic      [NUM_ROOT_PORTS-1:0]               link_retrain;
  logic      [NUM_ROOT_PORTS-1:0]               rx_valid;
  logic      [NUM_ROOT_PORTS-1:0][  BEAT_W-1:0] rx_data;
  logic      [NUM_ROOT_PORTS-1:0]               rx_sop;
  logic      [NUM_ROOT_PORTS-1:0]               rx_eop;
  wk_pkt_e   [NUM_ROOT_PORTS-1:0]               rx_type;
  logic      [NUM_ROOT_PORTS-1:0][NBYTES_W-1:0] rx_nbytes;
  logic      [NUM_ROOT_PORTS-1:0]               tx_valid;
  logic      [NUM_ROOT_PORTS-1:0]               tx_ready;
  logic      [NUM_ROOT_PORTS-1:0][  BEAT_W-1:0] tx_data;
  logic      [NUM_ROOT_PORTS-1:0]               tx_sop;
  logic      [NUM_ROOT_PORTS-1:0]               tx_eop;
  wk_pkt_e   [NUM_ROOT_PORTS-1:0]               tx_type;
  logic      [NUM_ROOT_PORTS-1:0][NBYTES_W-1:0] tx_nbytes;
  logic      [NUM_ROOT_PORTS-1:0]               tx_nullify;

  // axi subordinate
  logic      [  AXI_SUB_ID_W-1:0]               s_axi_awid;
  logic      [    AXI_ADDR_W-1:0]               s_axi_awaddr;
  logic      [               7:0]               s_axi_awlen;
  logic      [               2:0]               s_axi_awsize;
  logic      [               1:0]               s_axi_awburst;
  logic                                         s_axi_awvalid;
  logic                                         s_axi_awready;
  logic      [    AXI_DATA_W-1:0]               s_axi_wdata;
  logic      [    AXI_STRB_W-1:0]               s_axi_wstrb;
  logic                                         s_axi_wlast;
  logic                                         s_axi_wvalid;
  logic                                         s_axi_wready;
  logic      [  AXI_SUB_ID_W-1:0]               s_axi_bid;
  logic      [               1:0]               s_axi_bresp;
  logic                                         s_axi_bvalid;
  logic                                         s_axi_bready;
  logic      [  AXI_SUB_ID_W-1:0]               s_axi_arid;
  logic      [    AXI_ADDR_W-1:0]               s_axi_araddr;
  logic      [               7:0]               s_axi_arlen;
  logic      [               2:0]               s_axi_arsize;
  logic      [               1:0]               s_axi_arburst;
  logic                                         s_axi_arvalid;
  logic                                         s_axi_arready;
  logic      [  AXI_SUB_ID_W-1:0]               s_axi_rid;
  logic      [    AXI_DATA_W-1:0]               s_axi_rdata;
  logic      [               1:0]               s_axi_rresp;
  logic                                         s_axi_rlast;
  logic                                         s_axi_rvalid;
  logic                                         s_axi_rready;

  // axi manager
  logic      [  AXI_MGR_ID_W-1:0]               m_axi_awid;
  logic      [    AXI_ADDR_W-1:0]               m_axi_awaddr;
  logic      [               7:0]               m_axi_awlen;
  logic      [               2:0]               m_axi_awsize;
  logic      [               1:0]               m_axi_awburst;
  logic                                         m_axi_awvalid;
  logic                                         m_axi_awready;
  logic      [    AXI_DATA_W-1:0]               m_axi_wdata;
  logic      [    AXI_STRB_W-1:0]               m_axi_wstrb;
  logic                                         m_axi_wlast;
  logic                                         m_axi_wvalid;
  logic                                         m_axi_wready;
  logic      [  AXI_MGR_ID_W-1:0]               m_axi_bid;
  logic      [               1:0]               m_axi_bresp;
  logic                                         m_axi_bvalid;
  logic                                         m_axi_bready;
  logic      [  AXI_MGR_ID_W-1:0]               m_axi_arid;
  logic      [    AXI_ADDR_W-1:0]               m_axi_araddr;
  logic      [               7:0]               m_axi_arlen;
  logic      [               2:0]               m_axi_arsize;
  logic      [               1:0]               m_axi_arburst;
  logic                                         m_axi_arvalid;
  logic                                         m_axi_arready;
  logic      [  AXI_MGR_ID_W-1:0]               m_axi_rid;
  logic      [    AXI_DATA_W-1:0]               m_axi_rdata;
  logic      [               1:0]               m_axi_rresp;
  logic                                         m_axi_rlast;
  logic                                         m_axi_rvalid;
  logic                                         m_axi_rready;

  logic      [               3:0]               intx;
  logic                                         irq;

  wk_rc dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link_up),
      .link_rate    (link_rate),
      .link_width   (link_width),
      .link_disable (link_disable),
      .link_retrain (link_retrain),
      .rx_valid     (rx_valid),
      .rx_data      (rx_data),
      .rx_sop       (rx_sop),
      .rx_eop       (rx_eop),
      .rx_type      (rx_type),
      .rx_nbytes    (rx_nbytes),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx_data      (tx_data),
      .tx_sop       (tx_sop),
      .tx_eop       (tx_eop),
      .tx_type      (tx_type),
      .tx_nbytes    (tx_nbytes),
      .tx_nullify   (tx_nullify),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .intx         (intx),
      .irq          (irq)
  );

  // link partners and endpoints
  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_link
    wk_lp_phy phy (
        .port        (p),
        .clk         (clk),
        .rst_n       (partner_rst_n),
        .link_up     (link_up[p]),
        .link_rate   (link_rate[p]),
        .link_width  (link_width[p]),
        .link_disable(link_disable[p]),
        .link_retrain(link_retrain[p]),
        .rx_valid    (rx_valid[p]),
        .rx_data     (rx_data[p]),
        .rx_sop      (rx_sop[p]),
        .rx_eop      (rx_eop[p]),
        .rx_type     (rx_type[p]),
        .rx_nbytes   (rx_nbytes[p]),
        .tx_valid    (tx_valid[p]),
        .tx_ready    (tx_ready[p]),
        .tx_data     (tx_data[p]),
        .tx_sop      (tx_sop[p]),
        .tx_eop      (tx_eop[p]),
        .tx_type     (tx_type[p]),
        .tx_nbytes   (tx_nbytes[p]),
        .tx_nullify  (tx_nullify[p])
    );

    wk_lp_dll dll (
        .port (p),
        .clk  (clk),
        .rst_n(partner_rst_n)
    );

    wk_lp_endpoint endpoint (
        .port (p),
        .clk  (clk),
        .rst_n(partner_rst_n)
    );
  end

  wk_axi_mem_model mem_model (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  wk_cpu_model cpu_model (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (s_axi_awid),
      .awaddr (s_axi_awaddr),
      .awlen  (s_axi_awlen),
      .awsize (s_axi_awsize),
      .awburst(s_axi_awburst),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .wlast  (s_axi_wlast),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .bid    (s_axi_bid),
      .bresp  (s_axi_bresp),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .arid   (s_axi_arid),
      .araddr (s_axi_araddr),
      .arlen  (s_axi_arlen),
      .arsize (s_axi_arsize),
      .arburst(s_axi_arburst),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid    (s_axi_rid),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp),
      .rlast  (s_axi_rlast),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready)
  );

  wk_ref_model ref_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_disable(link_disable),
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
      .tx_nullify  (tx_nullify),
      .intx        (intx)
  );

  // clock, cycle count and watchdog
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !reset_request;
    partner_rst_n <= !(reset_request && !partners_kept);
    link_disable_seen <= link_disable;
    intx_seen <= intx;
    irq_seen <= irq;
    ->tick;
    // flush now and then, so a run stopped by its time limit still leaves its log
    if (cycle[13:0] == '0) $fflush();
    if (watchdog != 0 && cycle >= watchdog) begin
      $display("ERROR %0d: watchdog expired in test %s", cycle, test_name);
      wk_rc_test::dump_state();
      $fatal(1, "watchdog");
    end
  end

  // outputs that must stay low once the block has seen its reset on a clock edge
  logic in_reset;

  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n && in_reset) begin
      if (tx_valid != '0) error("tx_valid during reset");
      if (link_disable != '1) error("link_disable low during reset");
      if (link_retrain != '0) error("link_retrain during reset");
      if (intx != '0 || irq) error("interrupt during reset");
      if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid)
        error("axi subordinate active during reset");
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready)
        error("axi manager active during reset");
    end
  end

  // Initialization writes each of the 512 words of the largest memory and ends about 515 cycles
  // after rst_n rises, so the first 512 cycles are watched, or fewer if an AXI subordinate ready
  // shows that initialization has ended.
  localparam int INIT_WATCH_CYCLES = 512;
  int init_watch;

  always @(posedge clk) begin
    if (!rst_n) init_watch <= INIT_WATCH_CYCLES;
    else if (init_watch > 0) begin
      logic [4:0] active;
      active = {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready};
      if (s_axi_awready || s_axi_wready || s_axi_arready) init_watch <= 0;
      else init_watch <= init_watch - 1;
      if (s_axi_awready || s_axi_wready || s_axi_arready || init_watch == 1) init_windows++;
      if (active != '0 && !(s_axi_awready || s_axi_wready || s_axi_arready)) begin
        if (init_axi_active == 0)
          init_axi_first = $sformatf(
              "%0d cycles after rst_n rose, awvalid wvalid arvalid bready rready %b",
              INIT_WATCH_CYCLES - init_watch,
              active
          );
        init_axi_active++;
      end
    end
  end

  `include "wk_chk_binds.svh"
  `include "wk_rc_upset_binds.svh"

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    partner_rst_n = 1'b0;
    // the reset checks start on the second edge, after the block has seen its reset once, and
    // never on the random value this flop starts with
    in_reset = 1'b0;
    reset_request = 1'b1;
    create_link_models();
    create_axi_models();
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_first_access";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    $display("test %s", test_name);
    if ($test$plusargs("list_sites")) begin
      #1;
      foreach (upset_site_path[i])
      $display(
          "site %0d: %s %0d x %0d", i, upset_site_path[i], upset_site_words[i], upset_site_width[i]
      );
    end
    wk_rc_link_util::run_test(test_name);
    wk_rc_test::finish_test();
  end

endmodule
