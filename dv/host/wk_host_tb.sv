module wk_host_tb;
  import wk_pkg::*;
  import wk_host_tb_pkg::*;

  // Bench processes keep their bookkeeping in blocking assignments, and a
  // queue is filled by one process and emptied by another.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TAGS = 64;

  // credits of the host input in the bench, matching the bridge
  localparam int CREDIT_H[3] = '{ADV_PH, ADV_NPH, ADV_CPLH};
  localparam int CREDIT_D[3] = '{ADV_PD, ADV_NPD, ADV_CPLD};

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // signals

  logic [AXI_SUB_ID_W-1:0] s_axi_awid;
  logic [  AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [             7:0] s_axi_awlen;
  logic [             2:0] s_axi_awsize;
  logic [             1:0] s_axi_awburst;
  logic                    s_axi_awvalid;
  logic                    s_axi_awready;
  logic [  AXI_DATA_W-1:0] s_axi_wdata;
  logic [  AXI_STRB_W-1:0] s_axi_wstrb;
  logic                    s_axi_wlast;
  logic                    s_axi_wvalid;
  logic                    s_axi_wready;
  logic [AXI_SUB_ID_W-1:0] s_axi_bid;
  logic [             1:0] s_axi_bresp;
  logic                    s_axi_bvalid;
  logic                    s_axi_bready;
  logic [AXI_SUB_ID_W-1:0] s_axi_arid;
  logic [  AXI_ADDR_W-1:0] s_axi_araddr;
  logic [             7:0] s_axi_arlen;
  logic [             2:0] s_axi_arsize;
  logic [             1:0] s_axi_arburst;
  logic                    s_axi_arvalid;
  logic                    s_axi_arready;
  logic [AXI_SUB_ID_W-1:0] s_axi_rid;
  logic [  AXI_DATA_W-1:0] s_axi_rdata;
  logic [             1:0] s_axi_rresp;
  logic                    s_axi_rlast;
  logic                    s_axi_rvalid;
  logic                    s_axi_rready;

  logic [AXI_MGR_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [  AXI_STRB_W-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [AXI_MGR_ID_W-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [AXI_MGR_ID_W-1:0] m_axi_arid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [AXI_MGR_ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_W-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;

  wk_tlp_if to_voq ();
  wk_tlp_if from_reasm ();
  wk_tlp_if msi ();
  wk_credit_ret_if voq_ret ();
  logic [NUM_CLASSES-1:0] host_ready;
  wk_tag_if tag ();
  wk_mmio_if mmio ();
  wk_port_cfg_if route[NUM_ROOT_PORTS] ();
  wk_contain_if contain ();
  wk_discard_if discard ();
  wk_scrub_if scrub ();
  wk_scrub_if dma_scrub ();
  wk_err_if err ();
  logic [PORT_W-1:0] err_port;
  wk_err_if dma_err ();
  logic [PORT_W-1:0] dma_err_port;
  logic [2:0] stale_count;

  // the block enables the bridge once all of its memories are initialized, here its two buffers
  wk_host_bridge dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (scrub.init_done && dma_scrub.init_done),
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
      .to_voq       (to_voq),
      .voq_ret      (voq_ret),
      .from_reasm   (from_reasm),
      .host_ready   (host_ready),
      .msi          (msi),
      .tag          (tag),
      .mmio         (mmio),
      .route        (route),
      .contain      (contain),
      .discard      (discard),
      .scrub        (scrub),
      .dma_scrub    (dma_scrub),
      .err          (err),
      .err_port     (err_port),
      .dma_err      (dma_err),
      .dma_err_port (dma_err_port),
      .stale_count  (stale_count)
  );

  // bench knobs

  int voq_ready_rate = 100;
  int reasm_rate = 100;
  // output 8 finishes the tlp it has started and starts no other
  bit reasm_pause = 0;
  int cpu_rate = 100;
  int cpu_bready_rate = 100;
  int cpu_rready_rate = 100;
  int mem_aw_rate = 100;
  int mem_w_rate = 100;
  int mem_ar_rate = 100;
  int mem_r_rate = 100;
  // return bursts of different ids out of order and interleave their beats
  bit mem_reorder = 0;
  // cycles from a read burst's address to its first beat, a random jitter on top, and ids held back
  int mem_r_latency = 0;
  int mem_r_jitter = 0;
  logic [31:0] mem_r_hold_ids = '0;
  int mem_b_rate = 100;
  int mem_b_delay = 2;
  int ep_delay = 4;
  int ret_delay = 10;
  int ep_hold = 0;
  int ep_drop = 0;
  int ep_cpl_blocks = 2;
  int lookup_latency = 2;
  logic [2:0] ep_status = CPL_SC;
  // percent of endpoint completions and of inbound requests that carry a digest
  int ep_digest = 0;
  int in_digest = 0;
  logic ep_poison = 1'b0;
  logic [NUM_ROOT_PORTS-1:0] blocked = '0;
  // memory writes to this port are counted as they reach input 8, not matched
  int loose_port = -1;
  int loose_seen;
  int loose_blocked;
  wk_mps_e port_mps[NUM_ROOT_PORTS];
  logic port_rcb128[NUM_ROOT_PORTS];
  logic port_ido_cpl[NUM_ROOT_PORTS] = '{default: 1'b1};
  logic [63:0] mem_slverr_base = 64'hFFFF_0000_0000_0000;
  logic [63:0] mem_decerr_base = 64'hFFFF_0000_0000_0000;
  int scrub_period = 0;

  // configuration

  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_route
    logic [63:0] mem_lo;
    logic [63:0] pref_lo;
    assign mem_lo                     = MEM_WINDOW + MEM_STRIDE * port;
    assign pref_lo                    = PREF_WINDOW + PREF_STRIDE * port;
    assign route[port].mem_base       = mem_lo[31:20];
    assign route[port].mem_limit      = mem_lo[31:20] + 12'h00F;
    assign route[port].pref_base      = pref_lo[63:20];
    assign route[port].pref_limit     = pref_lo[63:20] + 44'h0FFF;
    assign route[port].sec_bus        = sec_bus_of(port);
    assign route[port].sub_bus        = sec_bus_of(port) + 8'd7;
    assign route[port].mem_enable     = 1'b1;
    assign route[port].bus_master     = 1'b1;
    assign route[port].hot_reset      = 1'b0;
    assign route[port].mps            = port_mps[port];
    assign route[port].rcb_128        = port_rcb128[port];
    assign route[port].ido_req_en     = port % 2 == 0;
    assign route[port].ido_cpl_en     = port_ido_cpl[port];
    assign route[port].link_disable   = 1'b0;
    assign route[port].retrain        = 1'b0;
    assign route[port].err_mask       = '0;
    assign route[port].err_contain_en = '0;
  end

  assign contain.contained   = blocked;
  assign contain.blocked     = {1'b0, blocked};
  assign contain.flush_valid = 1'b0;
  assign contain.flush_port  = '0;
  assign contain.reasm_valid = 1'b0;
  assign contain.reasm_port  = '0;
  assign contain.tags_valid  = 1'b0;
  assign contain.tags_port   = '0;

  // cpu writes dropped for a blocked port, by the port they are counted at
  int discards;
  int port_discards[NUM_ROOT_PORTS];
  // requests dropped in the bridge because their tag ended, for HOST_DISCARDS
  int ended_drops;

  always @(posedge clk) begin
    if (rst_n && discard.valid) begin
      discards++;
      if (int'(discard.port) >= NUM_ROOT_PORTS)
        fail($sformatf("discard at port %0d", discard.port));
      else port_discards[discard.port]++;
      if (discard.kind != wk_reg_pkg::DISCARD_POSTED)
        fail($sformatf("discard of counter %0d, expected DISCARD_POSTED", discard.kind));
    end
    if (rst_n && contain.discard_pulse[HOST_PORT]) ended_drops++;
    if (rst_n && contain.discard_pulse[NUM_ROOT_PORTS-1:0] != 0)
      fail("bridge raised a root port discard pulse");
    if (rst_n && (contain.flush_done != 0 || contain.reasm_done != 0 || contain.tags_done))
      fail("bridge raised a containment done bit");
  end

  // error events
  int err_count[NUM_ERR];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bit_index = 0; bit_index < NUM_ERR; bit_index++) begin
        if (err.event_pulse[bit_index]) err_count[bit_index]++;
      end
    end
  end

  // completer aborts of dma reads, each against the requester's port with the completion's header
  typedef struct {
    int           port;
    logic [127:0] hdr;
  } abort_event_t;

  abort_event_t abort_events[$];
  abort_event_t abort_sent  [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if ((dma_err.event_pulse & ~(NUM_ERR'(1) << ERR_COMPLETER_ABORT)) != '0)
        fail($sformatf("dma read error events %h", dma_err.event_pulse));
      if (dma_err.hdr_valid != dma_err.event_pulse[ERR_COMPLETER_ABORT])
        fail("dma read error header valid without its event");
      if (dma_err.event_pulse[ERR_COMPLETER_ABORT])
        abort_events.push_back('{port: int'(dma_err_port), hdr: dma_err.hdr});
    end
  end

  // scrubber requests of the read buffer and the dma read-data buffer
  int scrub_acks;
  int dma_scrub_acks;

  initial begin
    scrub.req = 1'b0;
    forever begin
      @(posedge clk);
      if (scrub_period != 0 && rst_n && cycle % scrub_period == 0) begin
        scrub.req <= 1'b1;
        do @(posedge clk); while (!scrub.ack);
        scrub_acks++;
        if (scrub.dbe) fail("scrub found an uncorrectable read buffer word");
        scrub.req <= 1'b0;
      end
    end
  end

  int dma_scrub_wait_longest;

  initial begin
    dma_scrub.req = 1'b0;
    forever begin
      @(posedge clk);
      if (scrub_period != 0 && rst_n && dma_scrub.init_done &&
          cycle % scrub_period == scrub_period / 2) begin
        int wait_cycles_now;
        wait_cycles_now = 0;
        dma_scrub.req <= 1'b1;
        do begin
          @(posedge clk);
          wait_cycles_now++;
        end while (!dma_scrub.ack);
        if (wait_cycles_now > dma_scrub_wait_longest) dma_scrub_wait_longest = wait_cycles_now;
        dma_scrub_acks++;
        if (dma_scrub.dbe) fail("scrub found an uncorrectable dma read-data buffer word");
        dma_scrub.req <= 1'b0;
      end
    end
  end

  // stale manager responses and reads the bridge has consumed
  int stale_seen;

  always @(posedge clk) if (rst_n) stale_seen += int'(stale_count);

  // bench state

  typedef enum {
    EXPECT_MEM,
    EXPECT_CFG,
    EXPECT_NONE
  } write_kind_e;

  typedef enum {
    READ_MEM,
    READ_REPLICATE,
    READ_ERROR
  } read_kind_e;

  typedef struct {
    logic [AXI_SUB_ID_W-1:0] id;
    logic [63:0]             addr;
    int                      len;
    int                      size;
    logic [1:0]              burst;
  } axi_cmd_t;

  typedef struct {
    logic [1:0] resp;
    int         tlps_before;
    int         issued;
  } exp_b_t;

  typedef struct {
    logic [63:0] addr;
    int          len;
    int          size;
    logic [1:0]  burst;
    read_kind_e  kind;
    logic [1:0]  resp;
    logic [31:0] dw;
    int          beat;
    longint      serve_from;
  } exp_r_t;

  typedef struct {
    logic        cfg;
    logic        type1;
    logic [63:0] addr;
    int          dwords;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [7:0]  data[$];
    int          port;
  } exp_wr_tlp_t;

  logic                early = 1'b0;
  axi_cmd_t            aw_q             [  $];
  logic        [127:0] w_data_q         [  $];
  logic        [ 15:0] w_strb_q         [  $];
  logic                w_last_q         [  $];
  axi_cmd_t            ar_q             [  $];
  exp_b_t              exp_b            [256] [$];
  exp_r_t              exp_r            [256] [$];
  exp_wr_tlp_t         exp_wr           [  $];
  int                  wr_tlps_expected;
  int                  wr_tlps_seen;
  int                  b_outstanding;
  int                  r_outstanding;
  int                  max_b_latency;

  typedef struct {
    tlp_t tlp;
    int   due;
    int   port;
    int   group;
  } reasm_item_t;

  typedef struct {
    wk_class_e cls;
    int        hdr;
    int        data;
    int        due;
  } credit_ret_t;

  // each 16-byte block as the endpoints served it, in serve order
  typedef struct {
    longint       number;
    logic [127:0] data;
    logic [15:0]  mask;
  } served_t;

  logic        [ 7:0] ep_mem             [logic [63:0]];
  served_t            served             [logic [63:0]] [$];
  longint             serves;
  logic        [31:0] ep_cfg             [logic [31:0]];
  reasm_item_t        reasm_q            [  $];
  credit_ret_t        ret_q              [  $];
  int                 used_hdr           [  3];
  int                 used_data          [  3];
  tlp_t               voq_tlp;
  logic               voq_in_tlp;
  logic               voq_sop_last;
  int                 cpu_reads_seen;
  int                 cpu_cfg_reads_seen;
  tlp_t               dropped_q          [  $];
  int                 voq_tlps;
  int                 serial;
  logic        [63:0] read_tag           [256];
  int                 peak_used_data     [  3];
  tlp_t               reasm_tlp;
  int                 reasm_beat;
  logic               reasm_busy;

  typedef struct {
    logic [TAG_W-1:0]  tag;
    logic [15:0]       requester_id;
    logic [PORT_W-1:0] port;
    logic [2:0]        status;
    logic              poisoned;
    int                byte_count;
    logic [6:0]        lower_addr;
    int                length;
    int                due;
  } lookup_t;

  logic    [TAGS-1:0]      tag_busy;
  logic    [TAGS-1:0][1:0] tag_gen;
  logic    [TAGS-1:0]      tag_cfg;
  logic    [TAGS-1:0]      tag_write;
  int                      tag_port        [TAGS];
  int                      tag_bc          [TAGS];
  logic    [     6:0]      tag_la          [TAGS];
  logic    [     7:0]      tag_ctx         [TAGS];
  lookup_t                 lookup_q        [   $];
  int                      expire_q        [   $];
  logic    [     7:0]      contain_end_q   [   $];
  int                      drops_seen;
  int                      unexpected_cpls;
  int                      tags_allocated;
  int                      max_busy;

  typedef struct {
    logic [AXI_MGR_ID_W-1:0] id;
    logic [63:0]             addr;
    int                      len;
    int                      beat;
    longint                  due;
    bit                      stale;
  } mem_cmd_t;

  typedef struct {
    logic [AXI_MGR_ID_W-1:0] id;
    logic [1:0]              resp;
    int                      due;
  } mem_b_t;

  typedef struct {
    logic [63:0] addr;
    int          dwords;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [7:0]  data[$];
  } dma_write_t;

  typedef struct {
    int          src;
    logic [63:0] addr;
    int          dwords;
    logic        ido;
    int          snapshot;
    int          bursts;
    bit          stale;
  } in_read_t;

  typedef struct {
    int          src;
    logic [63:0] next;
    int          remaining;
    logic        ro;
    logic        ido;
    logic        done;
    logic        started;
    logic        taken;
  } in_cpl_t;

  logic       [  7:0] host_mem                         [logic       [63:0]];
  logic       [  7:0] exp_host                         [logic       [63:0]];
  mem_cmd_t           maw_q                            [        $];
  logic       [127:0] mw_data_q                        [        $];
  logic       [ 15:0] mw_strb_q                        [        $];
  logic               mw_last_q                        [        $];
  mem_b_t             mb_q                             [        $];
  mem_cmd_t           mar_q                            [        $];
  int                 mr_pick;
  int                 mr_choices;
  int                 mr_most;
  int                 mr_ids_most;
  int                 mr_interleaved;
  bit                 mr_open;
  logic       [  4:0] mr_last_id;
  int                 b_count                          [       32];
  dma_write_t         dma_exp                          [NUM_PORTS]          [$];
  int                 dma_taken                        [NUM_PORTS];
  in_read_t           in_reads                         [        $];
  in_cpl_t            in_cpl                           [logic       [23:0]];
  int                 in_reads_open;
  int                 cpl_discarded;
  int                 in_cpls;
  int                 in_errors;
  int                 ar_count;
  int                 ar_passed;
  int                 read_src                         [logic       [63:0]];
  int                 read_snap                        [logic       [63:0]];

  logic       [ 31:0] regs                             [logic       [27:0]];
  int                 mmio_wait;
  logic               mmio_busy;
  int                 mmio_accesses;
  logic       [ 27:0] mmio_key;
  int                 watchdog_limit = WATCHDOG_CYCLES;
  int                 rdbuf_peak;

  // cpu side: axi4 manager driving the subordinate, with its expectations

  // address channel drivers
  always @(posedge clk) begin
    if (!rst_n && !early) begin
      s_axi_awvalid <= 1'b0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) s_axi_awvalid <= 1'b0;
      if ((!s_axi_awvalid || s_axi_awready) && aw_q.size() != 0 && $urandom_range(
              99
          ) < cpu_rate) begin
        axi_cmd_t cmd;
        cmd = aw_q.pop_front();
        s_axi_awvalid <= 1'b1;
        s_axi_awid    <= cmd.id;
        s_axi_awaddr  <= cmd.addr;
        s_axi_awlen   <= 8'(cmd.len);
        s_axi_awsize  <= 3'(cmd.size);
        s_axi_awburst <= cmd.burst;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && !early) begin
      s_axi_wvalid <= 1'b0;
    end else begin
      if (s_axi_wvalid && s_axi_wready) s_axi_wvalid <= 1'b0;
      if ((!s_axi_wvalid || s_axi_wready) && w_data_q.size() != 0 && $urandom_range(
              99
          ) < cpu_rate) begin
        s_axi_wvalid <= 1'b1;
        s_axi_wdata  <= w_data_q.pop_front();
        s_axi_wstrb  <= w_strb_q.pop_front();
        s_axi_wlast  <= w_last_q.pop_front();
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && !early) begin
      s_axi_arvalid <= 1'b0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) s_axi_arvalid <= 1'b0;
      if ((!s_axi_arvalid || s_axi_arready) && ar_q.size() != 0 && $urandom_range(
              99
          ) < cpu_rate) begin
        axi_cmd_t cmd;
        cmd = ar_q.pop_front();
        s_axi_arvalid <= 1'b1;
        s_axi_arid    <= cmd.id;
        s_axi_araddr  <= cmd.addr;
        s_axi_arlen   <= 8'(cmd.len);
        s_axi_arsize  <= 3'(cmd.size);
        s_axi_arburst <= cmd.burst;
      end
    end
  end

  always @(posedge clk) begin
    s_axi_bready <= rst_n && $urandom_range(99) < cpu_bready_rate;
    s_axi_rready <= rst_n && $urandom_range(99) < cpu_rready_rate;
  end

  // write responses: in order per id, and only once the burst's tlps have entered
  always @(posedge clk) begin
    if (rst_n && s_axi_bvalid && s_axi_bready) begin
      if (exp_b[s_axi_bid].size() == 0) begin
        fail($sformatf("write response for id %0d without a write", s_axi_bid));
      end else begin
        exp_b_t expect_b;
        expect_b = exp_b[s_axi_bid].pop_front();
        b_outstanding--;
        if (cycle - expect_b.issued > max_b_latency) max_b_latency = cycle - expect_b.issued;
        if (s_axi_bresp != expect_b.resp)
          fail($sformatf("id %0d bresp %0d, expected %0d", s_axi_bid, s_axi_bresp, expect_b.resp));
        if (wr_tlps_seen < expect_b.tlps_before)
          fail($sformatf(
               "id %0d write response before its tlps entered (%0d of %0d)",
               s_axi_bid,
               wr_tlps_seen,
               expect_b.tlps_before
               ));
      end
    end
  end

  // read data: the oldest read of each id, beat by beat
  function automatic logic [7:0] mem_byte(input logic [63:0] addr);
    if (ep_mem.exists(addr)) return ep_mem[addr];
    return backing_byte(addr);
  endfunction

  // A cpu write can change endpoint memory between the serve of a read and its R beat, so a
  // byte is checked against the data of the serves of its block since the read was issued.
  // Reads of one address by several ids in flight give several serves, any of which may be it.
  function automatic bit served_byte(input logic [63:0] addr, input longint since,
                                     input logic [7:0] got, output logic [7:0] want);
    logic [63:0] block;
    bit          found;
    block = {addr[63:4], 4'd0};
    found = 1'b0;
    want  = 8'hXX;
    if (served.exists(block)) begin
      foreach (served[block][k]) begin
        if (served[block][k].number > since && served[block][k].mask[addr[3:0]]) begin
          want  = served[block][k].data[8*addr[3:0]+:8];
          found = 1'b1;
          if (want == got) return 1'b1;
        end
      end
    end
    if (!found) want = mem_byte(addr);
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && s_axi_rvalid && s_axi_rready) begin
      if (exp_r[s_axi_rid].size() == 0) begin
        fail($sformatf("read data for id %0d without a read", s_axi_rid));
      end else begin
        exp_r_t        expect_r;
        logic   [63:0] addr;
        logic   [15:0] lanes;
        logic          last;
        expect_r = exp_r[s_axi_rid][0];
        addr =
            beat_address(expect_r.addr, expect_r.len, expect_r.size, expect_r.burst, expect_r.beat);
        lanes = beat_lanes(addr, expect_r.size);
        last = expect_r.beat == expect_r.len;
        if (read_src.exists(
                expect_r.addr
            ) && b_count[read_src[expect_r.addr]] < read_snap[expect_r.addr])
          fail($sformatf(
               "read data from input %0d returned before its earlier writes were answered",
               read_src[expect_r.addr]
               ));
        if (s_axi_rlast != last)
          fail($sformatf("id %0d beat %0d rlast %0d", s_axi_rid, expect_r.beat, s_axi_rlast));
        if (s_axi_rresp != expect_r.resp)
          fail($sformatf(
               "id %0d beat %0d rresp %0d, expected %0d",
               s_axi_rid,
               expect_r.beat,
               s_axi_rresp,
               expect_r.resp
               ));
        for (int k = 0; k < 16; k++) begin
          logic [7:0] want;
          logic       zeroed;
          unique case (expect_r.kind)
            READ_MEM:
            if (served_byte({addr[63:4], 4'(k)}, expect_r.serve_from, s_axi_rdata[8*k+:8], want))
              want = s_axi_rdata[8*k+:8];
            READ_REPLICATE: want = expect_r.dw[8*(k%4)+:8];
            default: want = 8'hFF;
          endcase
          // bytes outside a full-width incrementing read are zero
          zeroed = expect_r.kind == READ_MEM && expect_r.size == 4 && expect_r.burst == 2'b01 &&
              !lanes[k];
          if (zeroed) want = 8'h00;
          if ((lanes[k] || expect_r.kind == READ_ERROR || zeroed) && s_axi_rdata[8*k+:8] !== want)
            fail($sformatf(
                 "id %0d addr %h beat %0d byte %0d is %h, expected %h",
                 s_axi_rid,
                 expect_r.addr,
                 expect_r.beat,
                 k,
                 s_axi_rdata[8*k+:8],
                 want
                 ));
        end
        exp_r[s_axi_rid][0].beat++;
        if (last) begin
          void'(exp_r[s_axi_rid].pop_front());
          r_outstanding--;
        end
      end
    end
  end

  // bursts
  task automatic cpu_write(input logic [7:0] id, input logic [63:0] addr, input int len,
                           input int size, input logic [1:0] burst, input logic [127:0] data[$],
                           input logic [15:0] strb[$], input write_kind_e kind,
                           input logic [1:0] resp, input int port = 0, input logic type1 = 0);
    exp_b_t expect_b;
    if (kind == EXPECT_MEM) begin
      mem_write_t writes[$];
      split_write(addr, len, size, burst, data, strb, writes);
      foreach (writes[k]) begin
        exp_wr_tlp_t tlp;
        tlp.cfg      = 1'b0;
        tlp.type1    = 1'b0;
        tlp.addr     = writes[k].addr;
        tlp.dwords   = writes[k].dwords;
        tlp.first_be = writes[k].first_be;
        tlp.last_be  = writes[k].dwords == 1 ? 4'h0 : writes[k].last_be;
        tlp.data     = writes[k].data;
        tlp.port     = port;
        exp_wr.push_back(tlp);
        wr_tlps_expected++;
      end
    end else if (kind == EXPECT_CFG) begin
      exp_wr_tlp_t tlp;
      int lane;
      lane         = int'(addr[3:2]);
      tlp.cfg      = 1'b1;
      tlp.type1    = type1;
      tlp.addr     = addr;
      tlp.dwords   = 1;
      tlp.first_be = strb[0][4*lane+:4];
      tlp.last_be  = 4'h0;
      for (int k = 0; k < 4; k++) tlp.data.push_back(data[0][32*lane+8*k+:8]);
      tlp.port = port;
      exp_wr.push_back(tlp);
      wr_tlps_expected++;
    end
    expect_b.resp        = resp;
    expect_b.tlps_before = (kind == EXPECT_NONE) ? 0 : wr_tlps_expected;
    expect_b.issued      = cycle;
    exp_b[id].push_back(expect_b);
    b_outstanding++;
    aw_q.push_back('{id: id, addr: addr, len: len, size: size, burst: burst});
    for (int beat = 0; beat <= len; beat++) begin
      w_data_q.push_back(data[beat]);
      w_strb_q.push_back(strb[beat]);
      w_last_q.push_back(beat == len);
    end
  endtask

  task automatic cpu_read(input logic [7:0] id, input logic [63:0] addr, input int len,
                          input int size, input logic [1:0] burst, input read_kind_e kind,
                          input logic [1:0] resp, input logic [31:0] dw = '0);
    exp_r[id].push_back('{addr: addr, len: len, size: size, burst: burst, kind: kind,
                        resp: resp, dw: dw, beat: 0, serve_from: serves});
    r_outstanding++;
    ar_q.push_back('{id: id, addr: addr, len: len, size: size, burst: burst});
  endtask


  // host input stand-in with the endpoints behind the root ports, and the
  // output 8 stand-in that releases tlps toward the bridge

  // ready of the host input, and the two-cycle rule for new tlps
  always @(posedge clk) to_voq.ready <= rst_n && $urandom_range(99) < voq_ready_rate;

  function automatic int port_of_bus(input logic [7:0] bus);
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      if (bus >= sec_bus_of(port) && bus <= sec_bus_of(port) + 7) return port;
    end
    return -1;
  endfunction

  function automatic int port_of_addr(input logic [63:0] addr);
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      if (addr >= MEM_WINDOW + MEM_STRIDE * port && addr < MEM_WINDOW + MEM_STRIDE * 64'(port + 1))
        return port;
      if (addr >= PREF_WINDOW + PREF_STRIDE * port &&
          addr < PREF_WINDOW + PREF_STRIDE * port + 64'h1_0000_0000)
        return port;
    end
    return -1;
  endfunction

  // tlps given a digest, and those whose digest starts a beat of its own
  int digests;
  int digests_alone;

  function automatic void maybe_digest(tlp_t tlp, input int rate);
    if ($urandom_range(99) >= rate) return;
    add_digest(tlp);
    digests++;
    if (tlp.bytes.size() % 16 == 4) digests_alone++;
  endfunction

  function automatic void record_serve(input logic [63:0] addr, input logic [7:0] value);
    logic    [63:0] block;
    served_t        entry;
    block = {addr[63:4], 4'd0};
    if (!served.exists(
            block
        ) || served[block].size() == 0 || served[block][$].number != serves) begin
      entry = '{number: serves, data: '0, mask: '0};
      served[block].push_back(entry);
    end
    served[block][$].data[8*addr[3:0]+:8] = value;
    served[block][$].mask[addr[3:0]] = 1'b1;
  endfunction

  // the endpoint answers a read with completions split at 64-byte boundaries
  task automatic endpoint_read(input tlp_t req, input int port);
    tlp_t        piece;
    logic [63:0] first;
    logic [63:0] stop;
    int          total;
    int          skip_low;
    int          skip_high;
    int          due;
    logic [15:0] completer;
    logic [63:0] addr;
    completer = {sec_bus_of(port), 8'h00};
    skip_low  = 0;
    while (skip_low < 3 && !req.first_be() [skip_low] && req.first_be() != 0) skip_low++;
    if (req.length() == 1) begin
      skip_high = 0;
      while (skip_high < 3 && !req.first_be() [3-skip_high]) skip_high++;
      if (req.first_be() == 0) skip_high = 3;
    end else begin
      skip_high = 0;
      while (skip_high < 3 && !req.last_be() [3-skip_high]) skip_high++;
    end
    first = req.address();
    stop  = req.address() + 64'(4 * req.length());
    total = 4 * req.length() - skip_low - skip_high;
    due   = cycle + ep_delay + $urandom_range(ep_delay);
    serial++;
    serves++;
    if (ep_status != CPL_SC) begin
      logic [7:0] none[$];
      piece = make_completion(
          ep_status,
          total,
          completer,
          req.requester_id(),
          req.tag(),
          7'(first + 64'(skip_low)),
          1'b0,
          none
      );
      maybe_digest(piece, ep_digest);
      reasm_q.push_back('{tlp: piece, due: due, port: port, group: serial});
      return;
    end
    addr = first;
    while (addr < stop) begin
      logic [63:0] piece_end;
      logic [ 7:0] data      [$];
      int          blocks;
      blocks    = 1 + $urandom_range(ep_cpl_blocks - 1);
      piece_end = ((addr >> 6) + 64'(blocks)) << 6;
      if (piece_end > stop) piece_end = stop;
      for (logic [63:0] byte_addr = addr; byte_addr < piece_end; byte_addr++) begin
        data.push_back(mem_byte(byte_addr));
        record_serve(byte_addr, mem_byte(byte_addr));
      end
      piece = make_completion(
          CPL_SC,
          total - int'(addr - first) + ((addr == first) ? 0 : skip_low),
          completer,
          req.requester_id(),
          req.tag(),
          7'((addr == first) ? addr + 64'(skip_low) : addr),
          ep_poison,
          data
      );
      maybe_digest(piece, ep_digest);
      reasm_q.push_back('{tlp: piece, due: due, port: port, group: serial});
      addr = piece_end;
    end
  endtask

  task automatic endpoint_config(input tlp_t req, input int port);
    tlp_t        piece;
    logic [31:0] key;
    logic [ 7:0] data      [$];
    logic [15:0] completer;
    int          due;
    key       = {req.b(8), req.b(9), req.b(10), req.b(11)};
    completer = {req.b(8), req.b(9)};
    due       = cycle + ep_delay + $urandom_range(ep_delay);
    serial++;
    if (req.fmt() [1]) begin
      if (ep_status == CPL_SC)
        ep_cfg[key] = {req.payload(0), req.payload(1), req.payload(2), req.payload(3)};
    end else if (ep_status == CPL_SC) begin
      logic [31:0] value;
      value = ep_cfg.exists(key) ? ep_cfg[key] : {req.b(8), req.b(9), 16'h1234};
      for (int k = 0; k < 4; k++) data.push_back(value[8*(3-k)+:8]);
    end
    piece =
        make_completion(ep_status, 4, completer, req.requester_id(), req.tag(), 7'd0, 1'b0, data);
    maybe_digest(piece, ep_digest);
    reasm_q.push_back('{tlp: piece, due: due, port: port, group: serial});
  endtask

  // a write tlp of the cpu against the next one expected
  task automatic check_cpu_write(input tlp_t tlp);
    exp_wr_tlp_t want;
    logic        cfg;
    cfg = tlp.kind() == TYPE_CFG0 || tlp.kind() == TYPE_CFG1;
    wr_tlps_seen++;
    if (exp_wr.size() == 0) begin
      fail("write tlp that no burst asked for");
      return;
    end
    want = exp_wr.pop_front();
    if (cfg != want.cfg) fail("write tlp of the wrong kind");
    if (tlp.requester_id() != HOST_ID) fail("write tlp requester id");
    if (int'(tlp.meta.dest) != want.port)
      fail($sformatf("write tlp to port %0d, expected %0d", tlp.meta.dest, want.port));
    if (tlp.meta.cls != (cfg ? CLS_NP : CLS_P)) fail("write tlp class");
    if (tlp.ido() != (!cfg && want.port % 2 == 0))
      fail($sformatf("write tlp to port %0d with ido %0d", want.port, tlp.ido()));
    if (tlp.length() != want.dwords || tlp.dwords() != want.dwords)
      fail($sformatf(
           "write tlp at %h has %0d dwords, expected %0d at %h",
           tlp.address(),
           tlp.length(),
           want.dwords,
           want.addr
           ));
    if (tlp.first_be() != want.first_be || tlp.last_be() != want.last_be)
      fail($sformatf(
           "write tlp at %h byte enables %h %h, expected %h %h",
           want.addr,
           tlp.first_be(),
           tlp.last_be(),
           want.first_be,
           want.last_be
           ));
    if (cfg) begin
      if ((tlp.kind() == TYPE_CFG1) != want.type1) fail("configuration write type");
      if (tlp.cfg_target() != {want.addr[27:12], want.addr[11:2]})
        fail("configuration write target");
    end else if (tlp.address() != {want.addr[63:2], 2'b00}) begin
      fail($sformatf("write tlp address %h, expected %h", tlp.address(), want.addr));
    end
    for (int k = 0; k < 4 * want.dwords && k < want.data.size(); k++) begin
      logic [3:0] be;
      logic [7:0] got;
      be  = (k < 4) ? want.first_be : (k >= 4 * (want.dwords - 1)) ? want.last_be : 4'hF;
      got = tlp.payload(k);
      if (be[k%4] && got != want.data[k])
        fail($sformatf(
             "write tlp at %h byte %0d is %h, expected %h", want.addr, k, got, want.data[k]));
    end
  endtask

  task automatic voq_take(input tlp_t tlp);
    int port;
    voq_tlps++;
    if (int'(tlp.meta.dest) == HOST_PORT) begin
      tlp_t want;
      msi_seen++;
      if (msi_exp.size() == 0) begin
        fail("tlp to the host port that no msi asked for");
        return;
      end
      want = msi_exp.pop_front();
      if (tlp.bytes != want.bytes || tlp.meta != want.meta) fail("msi changed in the host input");
      return;
    end
    if (tlp.kind() == TYPE_CPL) begin
      // input 8 discards a tlp toward a blocked port at its last beat
      if (int'(tlp.meta.dest) < NUM_ROOT_PORTS && blocked[tlp.meta.dest]) begin
        cpl_discarded++;
        return;
      end
      check_inbound_completion(tlp);
      return;
    end
    if (tlp.kind() == TYPE_CFG0 || tlp.kind() == TYPE_CFG1) port = port_of_bus(tlp.b(8));
    else port = port_of_addr(tlp.address());
    if (port < 0) begin
      fail($sformatf("request to %h reaches no port", tlp.address()));
      return;
    end
    if (tlp.fmt() [1] && tlp.kind() == TYPE_MEM && port == loose_port) begin
      loose_seen++;
      if (blocked[port]) loose_blocked++;
      return;
    end
    if (tlp.fmt() [1]) begin
      check_cpu_write(tlp);
      if (tlp.kind() == TYPE_MEM) begin
        for (int k = 0; k < 4 * tlp.length(); k++) begin
          logic [3:0] be;
          be = (k < 4) ? tlp.first_be() : (k >= 4 * (tlp.length() - 1)) ? tlp.last_be() : 4'hF;
          if (be[k%4]) ep_mem[{tlp.address() [63:2], 2'b00}+64'(k)] = tlp.payload(k);
        end
      end else if (ep_drop == 0) begin
        endpoint_config(tlp, port);
      end else begin
        dropped_q.push_back(tlp);
      end
    end else begin
      if (tlp.requester_id() != HOST_ID) fail("read request requester id");
      if (int'(tlp.meta.dest) != port || tlp.meta.cls != CLS_NP) fail("read request sideband");
      if (tlp.ido() != (tlp.kind() == TYPE_MEM && port % 2 == 0))
        fail($sformatf("read request to port %0d with ido %0d", port, tlp.ido()));
      if (tlp.kind() == TYPE_MEM) begin
        cpu_reads_seen++;
        read_tag[tlp.tag()] = tlp.address();
      end else cpu_cfg_reads_seen++;
      if (ep_drop != 0) dropped_q.push_back(tlp);
      else if (tlp.kind() == TYPE_MEM) endpoint_read(tlp, port);
      else endpoint_config(tlp, port);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      voq_in_tlp   <= 1'b0;
      voq_sop_last <= 1'b0;
    end else begin
      voq_sop_last <= to_voq.valid && to_voq.ready && to_voq.sop;
      if (to_voq.valid && to_voq.ready) begin
        if (to_voq.sop && voq_sop_last) fail("host input took two new tlps in consecutive cycles");
        if (to_voq.sop == voq_in_tlp) fail("host input beat out of tlp framing");
        if (to_voq.sop) begin
          int cls;
          voq_tlp = new();
          voq_tlp.meta = to_voq.meta;
          voq_tlp.cycle = cycle;
          cls = int'(to_voq.meta.cls);
          used_hdr[cls]++;
          if (to_voq.data[6])
            used_data[cls] += (int'({to_voq.data[17:16], to_voq.data[31:24]}) + 3) / 4;
          if (used_data[cls] > peak_used_data[cls]) peak_used_data[cls] = used_data[cls];
          if (used_hdr[cls] > CREDIT_H[cls] || used_data[cls] > CREDIT_D[cls])
            fail($sformatf("host input credits of class %0d exceeded", cls));
        end
        for (int k = 0; k < (to_voq.eop ? int'(to_voq.nbytes) : 16); k++) begin
          voq_tlp.bytes.push_back(to_voq.data[8*k+:8]);
        end
        voq_in_tlp <= !to_voq.eop;
        if (to_voq.eop) begin
          if (!to_voq.good) fail("host input tlp without commit");
          ret_q.push_back('{cls: voq_tlp.meta.cls, hdr: 1,
                          data: voq_tlp.fmt() [1] ? (voq_tlp.length() + 3) / 4 : 0,
                          due: cycle + 2 + $urandom_range(ret_delay)});
          voq_take(voq_tlp);
        end
      end
    end
  end

  // credits come back once the cells would have left the store
  always @(posedge clk) begin
    voq_ret.valid <= 1'b0;
    if (rst_n && ret_q.size() != 0 && ret_q[0].due <= cycle) begin
      credit_ret_t ret;
      ret = ret_q.pop_front();
      voq_ret.valid <= 1'b1;
      voq_ret.cls   <= ret.cls;
      voq_ret.hdr   <= HDR_CREDIT_W'(ret.hdr);
      voq_ret.data  <= DATA_CREDIT_W'(ret.data);
      used_hdr[ret.cls] -= ret.hdr;
      used_data[ret.cls] -= ret.data;
    end
  end

  // output 8 stand-in: whole tlps with valid and ready, a class only while the
  // bridge has room for it, and tlps of one group in order

  function automatic wk_class_e class_of(input tlp_t tlp);
    if (tlp.kind() == TYPE_CPL) return CLS_CPL;
    if (tlp.fmt() [1] && tlp.kind() == TYPE_MEM) return CLS_P;
    return CLS_NP;
  endfunction

  // Output 8 sees host_ready some cycles before its start reaches the bridge, so
  // the stand-in can decide on host_ready as it was ready_lag cycles earlier.
  localparam int READY_HISTORY = 16;
  int ready_lag = 0;
  logic [READY_HISTORY-1:0][NUM_CLASSES-1:0] ready_history;

  always @(posedge clk) ready_history <= {ready_history[READY_HISTORY-2:0], host_ready};

  function automatic logic ready_seen(input wk_class_e cls);
    return (ready_lag == 0) ? host_ready[cls] : ready_history[ready_lag-1][cls];
  endfunction

  task automatic reasm_send(input tlp_t tlp, input int port, input int delay = 0);
    reasm_q.push_back('{tlp: tlp, due: cycle + delay, port: port, group: -1 - port});
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      from_reasm.valid <= 1'b0;
      reasm_busy = 1'b0;
    end else begin
      if (from_reasm.valid && from_reasm.ready) begin
        if (from_reasm.sop) reasm_taken_sop(reasm_tlp);
        if (from_reasm.eop) reasm_busy = 1'b0;
        reasm_beat++;
        from_reasm.valid <= 1'b0;
      end
      if (!reasm_busy && ep_hold == 0 && !reasm_pause && reasm_q.size() != 0) begin
        int candidates[$];
        bit seen[int];
        bit posted[NUM_PORTS];
        candidates.delete();
        seen.delete();
        posted = '{default: 0};
        foreach (reasm_q[k]) begin
          wk_class_e cls;
          int key;
          cls = class_of(reasm_q[k].tlp);
          key = 4 * reasm_q[k].group + int'(cls);
          if (!seen.exists(
                  key
              ) && (cls == CLS_P || !posted[reasm_q[k].port]) && reasm_q[k].due <= cycle &&
                  ready_seen(
                  cls
              ))
            candidates.push_back(k);
          seen[key] = 1'b1;
          if (cls == CLS_P) posted[reasm_q[k].port] = 1'b1;
        end
        if (candidates.size() != 0) begin
          int k;
          k = candidates[$urandom_range(candidates.size()-1)];
          reasm_tlp = reasm_q[k].tlp;
          reasm_tlp.meta.dest = PORT_W'(HOST_PORT);
          reasm_tlp.meta.cls = class_of(reasm_tlp);
          reasm_tlp.meta.src = PORT_W'(reasm_q[k].port);
          reasm_tlp.port = reasm_q[k].port;
          reasm_q.delete(k);
          reasm_busy = 1'b1;
          reasm_beat = 0;
        end
      end
      if (reasm_busy && (!from_reasm.valid || from_reasm.ready) && $urandom_range(
              99
          ) < reasm_rate && reasm_beat < reasm_tlp.beats()) begin
        from_reasm.valid <= 1'b1;
        from_reasm.data <= reasm_tlp.beat(reasm_beat);
        from_reasm.sop <= reasm_beat == 0;
        from_reasm.eop <= reasm_beat == reasm_tlp.beats() - 1;
        from_reasm.nbytes <= NBYTES_W'((reasm_beat == reasm_tlp.beats() - 1) ?
                                       reasm_tlp.end_bytes() : 16);
        from_reasm.meta <= reasm_tlp.meta;
        from_reasm.good <= 1'b1;
        from_reasm.nullify <= 1'b0;
      end
    end
  end

  // msi writes of the block, offered whole with their sideband
  tlp_t msi_q[$];
  tlp_t msi_exp[$];
  int msi_beat;
  int msi_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      msi.valid <= 1'b0;
      msi_beat = 0;
    end else begin
      if (msi.valid && msi.ready) begin
        msi.valid <= 1'b0;
        msi_beat++;
        if (msi_beat == msi_q[0].beats()) begin
          msi_exp.push_back(msi_q.pop_front());
          msi_beat = 0;
        end
      end
      if ((!msi.valid || msi.ready) && msi_q.size() != 0 && $urandom_range(99) < 80) begin
        msi.valid   <= 1'b1;
        msi.data    <= msi_q[0].beat(msi_beat);
        msi.sop     <= msi_beat == 0;
        msi.eop     <= msi_beat == msi_q[0].beats() - 1;
        msi.nbytes  <= NBYTES_W'((msi_beat == msi_q[0].beats() - 1) ? msi_q[0].end_bytes() : 16);
        msi.meta    <= msi_q[0].meta;
        msi.good    <= 1'b1;
        msi.nullify <= 1'b0;
      end
    end
  end

  // completion tracker stand-in, written from the tag interface protocol

  function automatic int free_tag();
    for (int index = 0; index < TAGS; index++) if (!tag_busy[index]) return index;
    return -1;
  endfunction

  always @(posedge clk) begin
    int   index;
    logic committed;
    if (!rst_n) begin
      tag_busy = '0;
      tag.alloc_ready  <= 1'b0;
      tag.lookup_ready <= 1'b0;
      tag.result_valid <= 1'b0;
      tag.end_valid    <= 1'b0;
      lookup_q.delete();
      expire_q.delete();
      contain_end_q.delete();
    end else begin
      tag.result_valid <= 1'b0;
      tag.end_valid    <= 1'b0;
      committed = 1'b0;

      // allocation
      if (tag.alloc_valid) begin
        if (!tag.alloc_ready) fail("tag taken while none was offered");
        index = int'(tag.alloc_tag[5:0]);
        tag_busy[index]  = 1'b1;
        tag_cfg[index]   = tag.alloc_config;
        tag_write[index] = tag.alloc_write;
        tag_port[index]  = int'(tag.alloc_port);
        tag_bc[index]    = (tag.alloc_byte_count == 0) ? 4096 : int'(tag.alloc_byte_count);
        tag_la[index]    = tag.alloc_lower_addr;
        tag_ctx[index]   = tag.alloc_ctx;
        tags_allocated++;
        if ($countones(tag_busy) > max_busy) max_busy = $countones(tag_busy);
        if (tag.alloc_config && (tag.alloc_byte_count != 4 || tag.alloc_lower_addr != 0))
          fail("configuration tag byte count or lower address");
      end

      // lookups commit in order after a fixed latency
      if (tag.lookup_valid && tag.lookup_ready) begin
        lookup_q.push_back(
            '{tag: tag.lookup_tag, requester_id: tag.lookup_requester_id, port: tag.lookup_port,
            status: tag.lookup_status, poisoned: tag.lookup_poisoned,
            byte_count: (tag.lookup_byte_count == 0) ? 4096 : int'(tag.lookup_byte_count),
            lower_addr: tag.lookup_lower_addr, length: int'(tag.lookup_length),
            due: cycle + lookup_latency});
      end
      if (lookup_q.size() != 0 && lookup_q[0].due <= cycle) begin
        lookup_t look;
        logic match;
        logic final_cpl;
        logic error;
        int delivered;
        look = lookup_q.pop_front();
        index = int'(look.tag[5:0]);
        match     = tag_busy[index] && tag_gen[index] == look.tag[7:6] &&
            look.requester_id == HOST_ID && int'(look.port) == tag_port[index] &&
            look.byte_count == tag_bc[index] && look.lower_addr == tag_la[index];
        error = look.status != CPL_SC || look.poisoned;
        delivered = 4 * look.length - int'(look.lower_addr[1:0]);
        final_cpl = error || tag_cfg[index] || delivered >= tag_bc[index];
        if (match) begin
          if (final_cpl) begin
            tag_busy[index] = 1'b0;
          end else begin
            tag_bc[index] -= delivered;
            tag_la[index] = 7'(tag_la[index] + 7'(delivered));
          end
        end else begin
          unexpected_cpls++;
        end
        tag.result_valid  <= 1'b1;
        tag.result_match  <= match;
        tag.result_final  <= final_cpl;
        tag.result_error  <= error;
        tag.result_config <= tag_cfg[index];
        tag.result_write  <= tag_write[index];
        tag.result_ctx    <= tag_ctx[index];
        committed = 1'b1;
      end

      // requests dropped toward a blocked port, ended as by containment
      if (tag.drop_valid) begin
        index = int'(tag.drop_tag[5:0]);
        drops_seen++;
        if (tag_busy[index] && tag_gen[index] == tag.drop_tag[7:6]) begin
          if (!blocked[tag_port[index]])
            fail($sformatf(
                 "tag %0h dropped toward port %0d, which is not blocked",
                 tag.drop_tag,
                 tag_port[index]
                 ));
          contain_end_q.push_back(tag.drop_tag);
        end
      end

      // tags ended by containment, one per cycle when no result commits
      if (!committed && expire_q.size() == 0 && contain_end_q.size() != 0 && tag.end_ready) begin
        logic [7:0] ended;
        ended = contain_end_q.pop_front();
        index = int'(ended[5:0]);
        if (tag_busy[index] && tag_gen[index] == ended[7:6]) begin
          tag_busy[index] = 1'b0;
          tag.end_valid   <= 1'b1;
          tag.end_tag     <= ended;
          tag.end_timeout <= 1'b0;
          tag.end_port    <= PORT_W'(tag_port[index]);
          tag.end_config  <= tag_cfg[index];
          tag.end_write   <= tag_write[index];
          tag.end_ctx     <= tag_ctx[index];
          tag_gen[index] = tag_gen[index] + 1'b1;
        end
      end

      // tags ended by the test, one per cycle when no result commits
      if (!committed && expire_q.size() != 0 && tag.end_ready) begin
        index = expire_q.pop_front();
        if (tag_busy[index]) begin
          tag_busy[index] = 1'b0;
          tag.end_valid  <= 1'b1;
          tag.end_tag    <= {tag_gen[index], 6'(index)};
          tag.end_timeout <= 1'b1;
          tag.end_port   <= PORT_W'(tag_port[index]);
          tag.end_config <= tag_cfg[index];
          tag.end_write  <= tag_write[index];
          tag.end_ctx    <= tag_ctx[index];
          tag_gen[index] = tag_gen[index] + 1'b1;
        end
      end

      // offer the next free tag
      index = free_tag();
      tag.alloc_ready  <= index >= 0;
      tag.alloc_tag    <= (index >= 0) ? {tag_gen[index], 6'(index)} : '0;
      tag.lookup_ready <= $urandom_range(99) < 90;
    end
  end

  initial tag_gen = '0;

  task automatic expire_busy_tags();
    for (int index = 0; index < TAGS; index++) if (tag_busy[index]) expire_q.push_back(index);
  endtask

  // the tags step of a port's containment, which ends the tags in use toward it
  task automatic contain_tags(input int port);
    @(posedge clk);
    for (int index = 0; index < TAGS; index++) begin
      if (tag_busy[index] && tag_port[index] == port)
        contain_end_q.push_back({tag_gen[index], 6'(index)});
    end
    while (contain_end_q.size() != 0) @(posedge clk);
  endtask

  // host memory behind the axi4 manager, with the inbound expectations

  function automatic logic [7:0] host_byte(input logic [63:0] addr);
    if (host_mem.exists(addr)) return host_mem[addr];
    return backing_byte(addr ^ 64'h0000_00A5_0000_5A00);
  endfunction

  function automatic logic [1:0] page_resp(input logic [63:0] addr);
    if (addr[63:12] == mem_slverr_base[63:12]) return 2'b10;
    if (addr[63:12] == mem_decerr_base[63:12]) return 2'b11;
    return 2'b00;
  endfunction

  // channel handshakes
  always @(posedge clk) begin
    m_axi_awready <= rst_n && $urandom_range(99) < mem_aw_rate;
    m_axi_wready  <= rst_n && $urandom_range(99) < mem_w_rate;
    m_axi_arready <= rst_n && $urandom_range(99) < mem_ar_rate;
  end

  // writes: checked against the tlp of their input, applied when whole
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 || m_axi_awaddr[3:0] != 0)
          fail("manager write burst shape");
        if ({1'b0, m_axi_awaddr[11:4]} + m_axi_awlen > 255) fail("manager write crosses 4 KB");
        if (m_axi_awid > AXI_MGR_ID_W'(HOST_PORT)) fail("manager write id is no input");
        maw_q.push_back('{id: m_axi_awid, addr: m_axi_awaddr, len: int'(m_axi_awlen), beat: 0,
                        stale: 1'b0, due: 0});
      end
      if (m_axi_wvalid && m_axi_wready) begin
        mw_data_q.push_back(m_axi_wdata);
        mw_strb_q.push_back(m_axi_wstrb);
        mw_last_q.push_back(m_axi_wlast);
      end
      if (maw_q.size() != 0 && mw_data_q.size() > maw_q[0].len) begin
        mem_cmd_t cmd;
        dma_write_t want;
        logic [1:0] resp;
        logic [7:0] enabled[logic [63:0]];
        cmd  = maw_q.pop_front();
        resp = 2'b00;
        enabled.delete();
        if (cmd.id > AXI_MGR_ID_W'(HOST_PORT) || dma_exp[int'(cmd.id)].size() == 0) begin
          fail($sformatf("manager write on id %0d that no input sent", cmd.id));
        end else begin
          want = dma_exp[int'(cmd.id)].pop_front();
          if (cmd.addr != {want.addr[63:4], 4'd0} ||
              cmd.len != int'(((want.addr + 64'(4 * want.dwords) - 1) >> 4) - (want.addr >> 4)))
            fail($sformatf(
                 "manager write %h len %0d does not match the tlp at %h of %0d dwords",
                 cmd.addr,
                 cmd.len,
                 want.addr,
                 want.dwords
                 ));
          for (int k = 0; k < 4 * want.dwords; k++) begin
            logic [3:0] be;
            be = (k < 4) ? want.first_be : (k >= 4 * (want.dwords - 1)) ? want.last_be : 4'hF;
            if (want.dwords == 1) be = want.first_be;
            if (be[k%4]) enabled[{want.addr[63:2], 2'b00}+64'(k)] = want.data[k];
          end
        end
        for (int beat = 0; beat <= cmd.len; beat++) begin
          logic [127:0] data;
          logic [ 15:0] strb;
          logic         last;
          data = mw_data_q.pop_front();
          strb = mw_strb_q.pop_front();
          last = mw_last_q.pop_front();
          if (last != (beat == cmd.len)) fail("manager wlast");
          for (int k = 0; k < 16; k++) begin
            logic [63:0] addr;
            addr = cmd.addr + 64'(16 * beat + k);
            if (strb[k] != enabled.exists(addr)) begin
              fail($sformatf("manager write strobe at %h is %0d", addr, strb[k]));
            end else if (strb[k]) begin
              if (data[8*k+:8] != enabled[addr])
                fail(
                    $sformatf(
                    "manager write byte at %h is %h, expected %h", addr, data[8*k+:8], enabled[addr]
                    ));
              if (page_resp(addr) == 2'b00) host_mem[addr] = data[8*k+:8];
              else resp = page_resp(addr);
            end
          end
        end
        mb_q.push_back('{id: cmd.id, resp: resp, due: cycle + mem_b_delay});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
    end else begin
      logic busy;
      busy = m_axi_bvalid;
      if (m_axi_bvalid && m_axi_bready) begin
        b_count[m_axi_bid]++;
        void'(mb_q.pop_front());
        busy = 1'b0;
      end
      if (!busy) begin
        m_axi_bvalid <= 1'b0;
        if (mb_q.size() != 0 && mb_q[0].due <= cycle && $urandom_range(99) < mem_b_rate) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= mb_q[0].id;
          m_axi_bresp  <= mb_q[0].resp;
        end
      end
    end
  end

  // reads: each tied to the inbound read it serves, in issue order per input, because
  // the reads of different inputs may pass each other
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      int pick;
      pick = -1;
      ar_count++;
      if (m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 || m_axi_araddr[3:0] != 0)
        fail("manager read burst shape");
      if ({1'b0, m_axi_araddr[11:4]} + m_axi_arlen > 255) fail("manager read crosses 4 KB");
      // a stale read may have been dropped before ar
      for (int i = 0; i < in_reads.size(); i++) begin
        if (16 + in_reads[i].src == int'(m_axi_arid)) begin
          if (in_reads[i].stale && in_reads[i].bursts == 0 &&
              m_axi_araddr != {in_reads[i].addr[63:4], 4'd0}) begin
            in_reads.delete(i);
            i--;
          end else begin
            pick = i;
            break;
          end
        end
      end
      if (pick < 0) begin
        fail($sformatf("manager read on id %0d that no inbound read asked for", m_axi_arid));
      end else begin
        in_read_t    want;
        logic [63:0] first;
        logic [63:0] last;
        logic [63:0] page_end;
        want     = in_reads[pick];
        first    = (want.bursts == 0) ? want.addr : {want.addr[63:12] + 1'b1, 12'd0};
        last     = want.addr + 64'(4 * want.dwords) - 1;
        page_end = {first[63:12], 12'hFFF};
        if (want.bursts == 0 && !want.ido && b_count[want.src] < want.snapshot)
          fail($sformatf(
               "read from input %0d issued before its earlier writes were answered", want.src));
        if (m_axi_araddr != {first[63:4], 4'd0} ||
            int'(m_axi_arlen) != int'((((last < page_end) ? last : page_end) >> 4) - (first >> 4)))
          fail($sformatf(
               "manager read %h len %0d for the read at %h of %0d dwords",
               m_axi_araddr,
               m_axi_arlen,
               want.addr,
               want.dwords
               ));
        if (pick != 0) ar_passed++;
        in_reads[pick].bursts++;
        if (last <= page_end) in_reads.delete(pick);
      end
      mar_q.push_back(
          '{id: m_axi_arid, addr: m_axi_araddr, len: int'(m_axi_arlen), beat: 0, stale: 1'b0,
          due: cycle + longint'(mem_r_latency) + longint'($urandom_range(mem_r_jitter))});
      if (mar_q.size() > mr_most) mr_most = mar_q.size();
      begin
        logic [31:0] ids;
        ids = '0;
        foreach (mar_q[i]) ids[mar_q[i].id] = 1'b1;
        if ($countones(ids) > mr_ids_most) mr_ids_most = $countones(ids);
      end
    end
  end

  // AXI keeps the bursts of one id in order, so a burst may go only when no older
  // burst of its id is waiting
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        mar_q[mr_pick].beat++;
        if (mar_q[mr_pick].beat > mar_q[mr_pick].len) mar_q.delete(mr_pick);
      end
      if ((!m_axi_rvalid || m_axi_rready) && mar_q.size() != 0 && $urandom_range(
              99
          ) < mem_r_rate) begin
        int eligible[$];
        logic [63:0] addr;
        eligible.delete();
        for (int i = 0; i < mar_q.size() && (mem_reorder || i == 0); i++) begin
          bit blocked;
          blocked = mar_q[i].due > cycle || mem_r_hold_ids[mar_q[i].id];
          for (int j = 0; j < i; j++) if (mar_q[j].id == mar_q[i].id) blocked = 1;
          if (!blocked) eligible.push_back(i);
        end
        if (eligible.size() > 1) mr_choices++;
        if (eligible.size() != 0) begin
          mr_pick = eligible[$urandom_range(eligible.size()-1)];
          addr = mar_q[mr_pick].addr + 64'(16 * mar_q[mr_pick].beat);
          if (mr_open && mar_q[mr_pick].id != mr_last_id) mr_interleaved++;
          mr_open    = mar_q[mr_pick].beat != mar_q[mr_pick].len;
          mr_last_id = mar_q[mr_pick].id;
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= mar_q[mr_pick].id;
          m_axi_rlast  <= mar_q[mr_pick].beat == mar_q[mr_pick].len;
          m_axi_rresp  <= page_resp(addr);
          for (int k = 0; k < 16; k++) m_axi_rdata[8*k+:8] <= host_byte(addr + 64'(k));
        end
      end
    end
  end

  // tlps taken from output 8: writes counted, reads queued, completions ordered
  task automatic reasm_taken_sop(input tlp_t tlp);
    int src;
    src = tlp.port;
    if (tlp.kind() == TYPE_CPL) begin
      // the data of a cpu read is checked against the writes counted here
      read_src[read_tag[tlp.cpl_tag()]]  = src;
      read_snap[read_tag[tlp.cpl_tag()]] = dma_taken[src];
    end else if (tlp.fmt() [1]) begin
      dma_taken[src]++;
    end else begin
      in_reads.push_back('{src: src, addr: tlp.address(), dwords: tlp.length(), ido: tlp.ido(),
                         snapshot: dma_taken[src], bursts: 0, stale: blocked[src]});
      if (in_cpl.exists({tlp.requester_id(), tlp.tag()}))
        in_cpl[{tlp.requester_id(), tlp.tag()}].taken = 1'b1;
      if (blocked[src]) forget_read(tlp.requester_id(), tlp.tag());
    end
  endtask

  // inbound traffic of the tests
  task automatic dma_write(input int src, input logic [63:0] addr, input int dwords,
                           input logic [3:0] first_be, input logic [3:0] last_be,
                           input logic [15:0] rid, input logic ido, input int delay = 0);
    dma_write_t       want;
    logic       [7:0] data [$];
    tlp_t             tlp;
    for (int k = 0; k < 4 * dwords; k++) data.push_back(8'($urandom));
    want.addr     = addr;
    want.dwords   = dwords;
    want.first_be = first_be;
    want.last_be  = (dwords == 1) ? 4'h0 : last_be;
    want.data     = data;
    dma_exp[src].push_back(want);
    for (int k = 0; k < 4 * dwords; k++) begin
      logic [3:0] be;
      be = (k < 4) ? first_be : (k >= 4 * (dwords - 1)) ? last_be : 4'hF;
      if (dwords == 1) be = first_be;
      if (be[k%4] && page_resp(addr + 64'(k)) == 2'b00)
        exp_host[{addr[63:2], 2'b00}+64'(k)] = data[k];
    end
    tlp = make_mem_request(1'b1, addr, dwords, first_be, want.last_be, rid, 8'h00, ido, data);
    maybe_digest(tlp, in_digest);
    reasm_send(tlp, src, delay);
  endtask

  task automatic dma_read(input int src, input logic [63:0] addr, input int dwords,
                          input logic [3:0] first_be, input logic [3:0] last_be,
                          input logic [15:0] rid, input logic [7:0] req_tag, input logic ido,
                          input logic ro = 1'b0, input int delay = 0);
    logic [ 7:0] none      [$];
    tlp_t        tlp;
    int          skip_low;
    int          skip_high;
    logic [ 3:0] be_last;
    logic [23:0] key;
    be_last  = (dwords == 1) ? first_be : last_be;
    skip_low = 0;
    while (skip_low < 3 && first_be != 0 && !first_be[skip_low]) skip_low++;
    skip_high = 0;
    while (skip_high < 3 && !be_last[3-skip_high]) skip_high++;
    if (first_be == 0) skip_high = 3;
    key = {rid, req_tag};
    in_cpl[key] = '{
        src: src,
        next: {addr[63:2], 2'b00} + 64'(skip_low),
        remaining: 4 * dwords - skip_low - skip_high,
        ro: ro,
        ido: ido,
        done: 1'b0,
        started: 1'b0,
        taken: 1'b0
    };
    in_reads_open++;
    tlp = make_mem_request(1'b0, addr, dwords, first_be, (dwords == 1) ? 4'h0 : last_be, rid,
                           req_tag, ido, none);
    tlp.bytes[2][5] = ro;
    maybe_digest(tlp, in_digest);
    reasm_send(tlp, src, delay);
  endtask

  // completions the bridge generates for inbound reads
  task automatic check_inbound_completion(input tlp_t tlp);
    logic    [23:0] key;
    in_cpl_t        state;
    int             payload;
    int             delivered;
    int             mps_bytes;
    int             rcb;
    key = {tlp.cpl_requester_id(), tlp.cpl_tag()};
    in_cpls++;
    if (!in_cpl.exists(key) || in_cpl[key].done) begin
      fail($sformatf("completion for requester %h tag %h that no read expects", key[23:8], key[7:0]
           ));
      return;
    end
    state     = in_cpl[key];
    mps_bytes = 128 << int'(port_mps[state.src]);
    rcb       = port_rcb128[state.src] ? 128 : 64;
    if (tlp.completer_id() != HOST_ID) fail("completer id of an inbound read completion");
    if (int'(tlp.meta.dest) != state.src || tlp.meta.cls != CLS_CPL)
      fail("sideband of an inbound read completion");
    if (tlp.ro() != state.ro || tlp.ido() != (state.ido && port_ido_cpl[state.src]))
      fail("attributes of a completion");
    if (tlp.byte_count() != state.remaining)
      fail($sformatf(
           "completion byte count %0d, expected %0d (length %0d, lower address %h, next %h)",
           tlp.byte_count(),
           state.remaining,
           tlp.length(),
           tlp.lower_address(),
           state.next
           ));
    if (tlp.status() != CPL_SC) begin
      logic bad;
      bad = 1'b0;
      for (
          logic [63:0] addr = state.next;
          addr < state.next + 64'(state.remaining) && !bad;
          addr = {addr[63:4], 4'd0} + 64'd16
      ) begin
        if (page_resp(addr) != 2'b00) begin
          bad = 1'b1;
          if (tlp.status() != ((page_resp(addr) == 2'b11) ? CPL_UR : CPL_CA))
            fail("status of an inbound read completion");
        end
      end
      if (!bad) fail("error completion for a read of good memory");
      if (tlp.dwords() != 0) fail("error completion with data");
      if (tlp.status() == CPL_CA) abort_sent.push_back('{port: state.src, hdr: tlp.beat(0)});
      in_cpl[key].done = 1'b1;
      in_reads_open--;
      in_errors++;
      return;
    end
    if (tlp.lower_address() != state.next[6:0])
      fail($sformatf(
           "completion lower address %h, expected %h", tlp.lower_address(), state.next[6:0]));
    payload   = 4 * tlp.length();
    delivered = payload - int'(state.next[1:0]);
    if (payload > mps_bytes) fail($sformatf("completion of %0d bytes above the mps", payload));
    if (delivered > state.remaining) delivered = state.remaining;
    for (int k = 0; k < delivered; k++) begin
      logic [63:0] addr;
      logic [ 7:0] got;
      logic [ 7:0] want;
      addr = state.next + 64'(k);
      got  = tlp.payload(int'(state.next[1:0]) + k);
      want = host_byte(addr);
      if (got != want) fail($sformatf("completion byte at %h is %h, expected %h", addr, got, want));
    end
    if (delivered < state.remaining && (({state.next[63:2], 2'b00} + 64'(payload)) % 64'(rcb)) != 0)
      fail("completion ends off the read completion boundary");

    // a remainder within one mps of its first dword goes whole, otherwise the first
    // piece ends at the last boundary within one mps and every later piece is one mps long
    begin
      logic [63:0] piece_end;
      if ({state.next[63:2], 2'b00} + 64'(mps_bytes) >= state.next + 64'(state.remaining))
        piece_end = state.next + 64'(state.remaining);
      else if (state.started) piece_end = state.next + 64'(mps_bytes);
      else piece_end = (({state.next[63:2], 2'b00} + 64'(mps_bytes)) / 64'(rcb)) * 64'(rcb);
      if (state.next + 64'(delivered) != piece_end)
        fail($sformatf(
             "completion at %h ends at %h, expected %h (mps %0d, rcb %0d)",
             state.next,
             state.next + 64'(delivered),
             piece_end,
             mps_bytes,
             rcb
             ));
    end
    in_cpl[key].started   = 1'b1;
    in_cpl[key].next      = state.next + 64'(delivered);
    in_cpl[key].remaining = state.remaining - delivered;
    if (in_cpl[key].remaining == 0) begin
      in_cpl[key].done = 1'b1;
      in_reads_open--;
    end
  endtask

  task automatic check_host_memory();
    foreach (exp_host[addr]) begin
      if (host_byte(addr) != exp_host[addr])
        fail($sformatf("host memory at %h is %h, expected %h", addr, host_byte(addr), exp_host[addr]
             ));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (dma_exp[port].size() != 0)
        fail($sformatf("writes of input %0d never reached memory", port));
    end
  endtask

  // block registers and bus 0 configuration space stand-in

  always @(posedge clk) begin
    if (!rst_n) begin
      mmio.ready     <= 1'b0;
      mmio.rsp_valid <= 1'b0;
      mmio_busy      <= 1'b0;
    end else begin
      mmio.rsp_valid <= 1'b0;
      mmio.ready     <= !mmio_busy && $urandom_range(99) < 60;
      if (mmio.req && mmio.ready) begin
        if (mmio_busy) fail("second local access before the first was answered");
        mmio_busy <= 1'b1;
        mmio_wait <= 2 + $urandom_range(4);
        mmio_key  <= {mmio.ecam, mmio.addr[26:2], 2'b00};
        mmio_accesses++;
        if (mmio.write) begin
          logic [31:0] old;
          logic [27:0] key;
          key = {mmio.ecam, mmio.addr[26:2], 2'b00};
          old = regs.exists(key) ? regs[key] : '0;
          for (int k = 0; k < 4; k++) if (mmio.be[k]) old[8*k+:8] = mmio.wdata[8*k+:8];
          if (!(mmio.addr[15] && !mmio.ecam)) regs[key] = old;
        end
      end else if (mmio_busy) begin
        if (mmio_wait == 0) begin
          mmio.rsp_valid <= 1'b1;
          mmio.rsp_err   <= mmio_key[15] && !mmio_key[27];
          mmio.rdata     <= regs.exists(mmio_key) ? regs[mmio_key] : 32'hFFFF_FFFF;
          mmio_busy      <= 1'b0;
        end else begin
          mmio_wait <= mmio_wait - 1;
        end
      end
    end
  end

  // run control

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("watchdog expired in test %s at cycle %0d", test_name, cycle);
      $display("outstanding: b %0d r %0d inbound reads %0d reasm %0d", b_outstanding,
               r_outstanding, in_reads_open, reasm_q.size());
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    wait_cycles(20);
    while (b_outstanding != 0 || r_outstanding != 0 || in_reads_open != 0 || reasm_q.size() != 0 ||
           reasm_busy || aw_q.size() != 0 || ar_q.size() != 0 || w_data_q.size() != 0 ||
           maw_q.size() != 0 || mb_q.size() != 0 || mar_q.size() != 0 || ret_q.size() != 0 ||
           msi_q.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(50);
  endtask

  task automatic final_checks();
    for (int cls = 0; cls < 3; cls++) begin
      if (used_hdr[cls] != 0 || used_data[cls] != 0)
        fail($sformatf("host input credits of class %0d still held", cls));
    end
    if (exp_wr.size() != 0) fail($sformatf("%0d expected write tlps never arrived", exp_wr.size()));
    check_host_memory();
    if (err_count[ERR_UNCORR_INTERNAL] != 0) fail("read buffer reported an uncorrectable error");
  endtask

  task automatic finish_test();
    final_checks();
    $display("%s: %0d cycles, %0d write tlps, %0d reads and %0d configuration reads sent,",
             test_name, cycle, wr_tlps_seen, cpu_reads_seen, cpu_cfg_reads_seen);
    $display("  %0d tags, %0d inbound completions, %0d manager reads, %0d local accesses",
             tags_allocated, in_cpls, ar_count, mmio_accesses);
    $display("  peak credits held: posted %0d, non-posted %0d, completion %0d", peak_used_data[0],
             peak_used_data[1], peak_used_data[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  // stimulus helpers

  function automatic logic [63:0] mem_addr(input int port, input logic [31:0] offset);
    return MEM_WINDOW + MEM_STRIDE * port + 64'(offset);
  endfunction

  function automatic logic [63:0] pref_addr(input int port, input logic [31:0] offset);
    return PREF_WINDOW + PREF_STRIDE * port + 64'(offset);
  endfunction

  function automatic logic [63:0] ecam_addr(input logic [7:0] bus, input logic [4:0] device,
                                            input logic [2:0] function_number,
                                            input logic [11:0] register);
    return ECAM_BASE + {36'd0, bus, device, function_number, register};
  endfunction

  function automatic logic [15:0] random_strobe(input int style, input logic [15:0] lanes);
    logic [15:0] strb;
    int lo;
    int hi;
    unique case (style)
      0: strb = lanes;
      1: begin
        lo   = $urandom_range(15);
        hi   = $urandom_range(15, lo);
        strb = lanes & 16'(((32'd1 << (hi + 1)) - 1) & ~((32'd1 << lo) - 1));
      end
      2: strb = lanes & 16'($urandom);
      default: strb = lanes & ~(16'hF << (4 * $urandom_range(3)));
    endcase
    return strb;
  endfunction

  task automatic random_write(input logic [7:0] id, input int port, input logic wide,
                              input int max_len, input int style);
    logic [ 63:0] addr;
    logic [127:0] data [$];
    logic [ 15:0] strb [$];
    int           len;
    len = $urandom_range(max_len);
    addr = wide ? pref_addr(port, $urandom_range(32'hFFFF)) :
        mem_addr(port, $urandom_range(32'hFFFF));
    if ((addr & 64'hFFF) + 64'(16 * len + 16) > 64'h1000) addr = addr & ~64'hFFF;
    for (int beat = 0; beat <= len; beat++) begin
      logic [127:0] value;
      for (int k = 0; k < 4; k++) value[32*k+:32] = $urandom;
      data.push_back(value);
      strb.push_back(random_strobe(style, beat_lanes(beat_address(addr, len, 4, 2'b01, beat), 4)));
    end
    cpu_write(id, addr, len, 4, 2'b01, data, strb, EXPECT_MEM, 2'b00, port);
  endtask

  task automatic shaped_write(input logic [7:0] id, input logic [63:0] addr, input int len,
                              input int size, input logic [1:0] burst, input int port);
    logic [127:0] data[$];
    logic [ 15:0] strb[$];
    for (int beat = 0; beat <= len; beat++) begin
      logic [127:0] value;
      for (int k = 0; k < 4; k++) value[32*k+:32] = $urandom;
      data.push_back(value);
      strb.push_back(beat_lanes(beat_address(addr, len, size, burst, beat), size));
    end
    cpu_write(id, addr, len, size, burst, data, strb, EXPECT_MEM, 2'b00, port);
  endtask

  task automatic single_write(
      input logic [7:0] id, input logic [63:0] addr, input logic [31:0] value, input logic [3:0] be,
      input write_kind_e kind, input logic [1:0] resp, input int port = 0, input logic type1 = 0);
    logic [127:0] data[$];
    logic [ 15:0] strb[$];
    data.push_back({4{value}});
    strb.push_back(16'(be) << (4 * addr[3:2]));
    cpu_write(id, addr, 0, 2, 2'b01, data, strb, kind, resp, port, type1);
  endtask

  task automatic random_read(input logic [7:0] id, input int port, input int max_len);
    logic [63:0] addr;
    int          len;
    len = $urandom_range(max_len);
    addr = ($urandom_range(1) != 0) ? pref_addr(port, $urandom_range(32'hFFFF)) :
        mem_addr(port, $urandom_range(32'hFFFF));
    if ((addr & 64'hFFF) + 64'(16 * len + 16) > 64'h1000) addr = addr & ~64'hFFF;
    cpu_read(id, addr, len, 4, 2'b01, READ_MEM, 2'b00);
  endtask

  // tests

  task automatic test_wr_split();
    voq_ready_rate = 70;
    for (int k = 0; k < 300; k++) begin
      random_write(8'($urandom_range(7)), $urandom_range(7), 1'($urandom_range(1)), 40,
                   $urandom_range(3));
      if (k % 20 == 0) wait_cycles(50);
    end
    // bursts that cross 512-byte boundaries and end at a 4 KB page
    shaped_write(8'd1, mem_addr(2, 32'h1F8), 63, 4, 2'b01, 2);
    shaped_write(8'd1, mem_addr(2, 32'hF00), 15, 4, 2'b01, 2);
    drain();
    if (wr_tlps_seen < 600) fail("too few write tlps to exercise the split");
  endtask

  task automatic test_b_timing();
    ep_delay  = 30;
    ret_delay = 3000;
    // whole 512-byte writes first, so that the data credits run out before the headers
    for (int k = 0; k < 30; k++) begin
      shaped_write(8'($urandom_range(3)), mem_addr(k % 8, 32'h1_0000 + 32'h400 * k), 63, 4, 2'b01,
                   k % 8);
    end
    drain();
    if (peak_used_data[CLS_P] != CREDIT_D[CLS_P]) fail("posted data credits never ran out");
    voq_ready_rate = 15;
    ret_delay = 400;
    for (int k = 0; k < 80; k++) begin
      random_write(8'($urandom_range(3)), $urandom_range(7), 1'b0, 63, $urandom_range(1));
      if (k % 8 == 0) begin
        single_write(8'($urandom_range(3)), ecam_addr(sec_bus_of(k % 8), 0, 0, 12'h010), $urandom,
                     4'hF, EXPECT_CFG, 2'b00, k % 8, 0);
        single_write(8'($urandom_range(3)), REG_BASE + 64'h40, $urandom, 4'hF, EXPECT_NONE, 2'b00);
      end
    end
    drain();
    if (mmio_accesses != 10) fail($sformatf("%0d register writes reached wk_cfg", mmio_accesses));
  endtask

  task automatic test_rd_order();
    ep_delay = 40;
    ep_cpl_blocks = 4;
    cpu_rready_rate = 70;
    for (int k = 0; k < 200; k++) begin
      random_read(8'($urandom_range(7)), $urandom_range(7), 63);
      if (k % 10 == 0) wait_cycles($urandom_range(100));
    end
    drain();
    if (cpu_reads_seen != 200) fail("read requests issued");
  endtask

  always @(posedge clk) begin
    if (rst_n && int'(dut.u_rdctl.used_q) > rdbuf_peak) rdbuf_peak = int'(dut.u_rdctl.used_q);
  end

  // Every read accepted on ar behind an open read of its id holds (ARLEN + 1) x 16
  // bytes of the read buffer, rounded up to 32, so those reads never add up to
  // more than the buffer.
  int sub_words[256][$];
  int sub_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (sub_words[id]) sub_words[id].delete();
      sub_held = 0;
    end else begin
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && sub_words[s_axi_rid].size() != 0) begin
        void'(sub_words[s_axi_rid].pop_front());
        if (sub_words[s_axi_rid].size() != 0) sub_held -= sub_words[s_axi_rid][0];
      end
      if (s_axi_arvalid && s_axi_arready) begin
        if (sub_words[s_axi_arid].size() != 0) sub_held += (int'(s_axi_arlen) + 2) / 2;
        sub_words[s_axi_arid].push_back((int'(s_axi_arlen) + 2) / 2);
        if (sub_held > RDBUF_WORDS)
          fail($sformatf(
               "reads behind open reads of their id hold %0d words, over the buffer", sub_held));
      end
    end
  end

  task automatic test_rd_buffer();
    ep_delay = 200;
    ep_cpl_blocks = 8;
    cpu_rready_rate = 80;
    scrub_period = 300;
    for (int k = 0; k < 12; k++)
      cpu_read(8'd5, mem_addr(k % 8, 32'h1000 * k), 255, 4, 2'b01, READ_MEM, 2'b00);
    for (int k = 0; k < 40; k++) begin
      random_read(8'($urandom_range(3)), $urandom_range(7), 255);
      random_read(8'd9, $urandom_range(7), 31);
    end
    drain();
    if (rdbuf_peak < 384) fail($sformatf("read buffer peak %0d words, never filled", rdbuf_peak));
    if (scrub_acks == 0) fail("scrubber never got a slot");
  endtask

  task automatic test_rd_many();
    ep_hold = 1;
    for (int k = 0; k < 64; k++)
      cpu_read(8'(k), mem_addr(k % 8, 32'h1000 * (k / 8)), 255, 4, 2'b01, READ_MEM, 2'b00);
    while (cpu_reads_seen < 64) begin
      @(posedge clk);
      if (cycle > 20000) break;
    end
    if (cpu_reads_seen != 64)
      fail($sformatf("only %0d of 64 reads went out together", cpu_reads_seen));
    if (max_busy != 64) fail($sformatf("%0d tags in use at most", max_busy));
    if (rdbuf_peak != 0) fail("reads with distinct ids used the read buffer");
    ep_hold = 0;
    drain();
  endtask

  // the same with completions of 512 bytes that output 8 starts on a late host_ready
  task automatic test_rd_many_large();
    ep_cpl_blocks = 8;
    ready_lag     = 10;
    ep_hold       = 1;
    for (int k = 0; k < 64; k++)
      cpu_read(8'(k), mem_addr(k % 8, 32'h1000 * (k / 8)), 255, 4, 2'b01, READ_MEM, 2'b00);
    while (cpu_reads_seen < 64) begin
      @(posedge clk);
      if (cycle > 20000) break;
    end
    if (cpu_reads_seen != 64)
      fail($sformatf("only %0d of 64 reads went out together", cpu_reads_seen));
    ep_hold = 0;
    drain();
  endtask

  task automatic test_fixed_wrap();
    int requests;
    requests = cpu_reads_seen;
    ep_delay = 20;
    for (int k = 0; k < 40; k++) begin
      int port;
      logic [63:0] base;
      int len;
      port = $urandom_range(7);
      base = mem_addr(port, $urandom_range(32'hFFF0) & ~32'h0F);
      // the narrow incrementing burst below reaches 44 bytes past the base and must not cross 4 KB
      if (base[11:0] >= 12'hFD0) base = base - 64'h40;
      // fixed bursts, full and narrow, one request per beat
      len = $urandom_range(7);
      cpu_read(8'($urandom_range(3)), base + 64'($urandom_range(15) & 12), len, 4 - $urandom_range(1
               ) * 2, 2'b00, READ_MEM, 2'b00);
      // one request for each of the three bursts below
      requests += len + 4;
      // wrap bursts of 2, 4, 8 and 16 beats from any beat of the container
      len = (2 << $urandom_range(3)) - 1;
      cpu_read(8'($urandom_range(3)), base & ~64'hFF | 64'(16 * $urandom_range(len)), len, 4, 2'b10,
               READ_MEM, 2'b00);
      // narrow incrementing and wrapping bursts
      cpu_read(8'($urandom_range(3)), base + 64'(4 * $urandom_range(3)), $urandom_range(7), 2,
               2'b01, READ_MEM, 2'b00);
      cpu_read(8'($urandom_range(3)), base + 64'(4 * $urandom_range(3)), 3, 2, 2'b10, READ_MEM,
               2'b00);
      // the same shapes written
      shaped_write(8'($urandom_range(3)), mem_addr(port, 32'h2_0000 + 32'h100 * k), $urandom_range(7
                   ), 4, 2'b00, port);
      shaped_write(8'($urandom_range(3)), mem_addr(
                   port, 32'h3_0000 + 32'h100 * k + 32'(16 * $urandom_range(3))), 3, 4, 2'b10,
                   port);
      shaped_write(8'($urandom_range(3)), mem_addr(
                   port, 32'h4_0000 + 32'h100 * k + 32'(4 * $urandom_range(3))), $urandom_range(9),
                   2, 2'b01, port);
      // narrow byte beats that join into one write
      shaped_write(8'($urandom_range(3)), mem_addr(
                   port, 32'h5_0000 + 32'h100 * k + 32'($urandom_range(15))), $urandom_range(15), 0,
                   2'b01, port);
      wait_cycles(30);
    end
    drain();
    if (cpu_reads_seen != requests)
      fail($sformatf("%0d read requests, expected %0d", cpu_reads_seen, requests));
  endtask

  // buffered allocations, and the most read buffer reservations held at once
  int buffered_allocs;
  int ring_peak;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_rdctl.commit && dut.u_rdctl.buffered) buffered_allocs++;
      if (int'(dut.u_rdctl.ring_count_q) > ring_peak) ring_peak = int'(dut.u_rdctl.ring_count_q);
    end
  end

  // Once every read has finished, 4 KB reads of one id behind a held 4 KB read
  // reserve the whole buffer, so all five are taken on ar before any data returns.
  int cpu_ar_taken;

  always @(posedge clk) if (rst_n && s_axi_arvalid && s_axi_arready) cpu_ar_taken++;

  task automatic check_buffer_free(input int port);
    int start;
    int waited;
    ep_hold = 1;
    start   = cpu_ar_taken;
    for (int k = 0; k < 5; k++)
      cpu_read(8'd1, mem_addr(port, 32'hA_0000 + 32'h1000 * k), 255, 4, 2'b01, READ_MEM, 2'b00);
    waited = 0;
    while (cpu_ar_taken - start < 5 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (cpu_ar_taken - start < 5)
      fail($sformatf("%0d of 5 reads taken on ar with the buffer empty", cpu_ar_taken - start));
    ep_hold = 0;
    drain();
  endtask

  // a FIXED, WRAP or INCR burst of full beats inside one 256-byte block
  task automatic mixed_read(input logic [7:0] id, input int port);
    logic [63:0] base;
    logic [ 1:0] burst;
    int          len;
    int          beat;
    base  = mem_addr(port, $urandom_range(32'hFFFF) & ~32'hFF);
    burst = 2'($urandom_range(2));
    if (burst == 2'b10) begin
      len  = (2 << $urandom_range(3)) - 1;
      beat = $urandom_range(len);
    end else begin
      len  = $urandom_range(15);
      beat = (burst == 2'b00) ? $urandom_range(15) : $urandom_range(15 - len);
    end
    cpu_read(id, base + 64'(16 * beat), len, 4, burst, READ_MEM, 2'b00);
  endtask

  task automatic test_rd_ring();
    int fixed_beats[8] = '{1, 16, 3, 12, 2, 6, 8, 14};
    int wrap_beats [4] = '{2, 16, 4, 8};
    ep_delay = 50;

    // 22 reads on ids 0 to 7, 76 requests, then a 4-beat and a 2-beat wrap
    for (int round = 0; round < 8; round++) begin
      for (int k = 0; k < 22; k++) begin
        logic [63:0] base;
        logic [ 1:0] burst;
        int          len;
        int          beat;
        base = mem_addr(k % NUM_ROOT_PORTS, 32'h1_0000 * round + 32'h100 * k);
        if (k % 3 == 0) begin
          len   = fixed_beats[k/3] - 1;
          burst = 2'b00;
          beat  = k % 16;
        end else if (k % 3 == 1) begin
          len   = wrap_beats[k%4] - 1;
          burst = 2'b10;
          beat  = k % wrap_beats[k%4];
        end else begin
          len   = k % 12;
          burst = 2'b01;
          beat  = k % 4;
        end
        cpu_read(8'(k % 8), base + 64'(16 * beat), len, 4, burst, READ_MEM, 2'b00);
      end
      cpu_read(8'd3, mem_addr(round, 32'h8_0040), 3, 4, 2'b10, READ_MEM, 2'b00);
      cpu_read(8'd6, mem_addr(round, 32'h8_0110), 1, 4, 2'b10, READ_MEM, 2'b00);
      if (round % 2 == 1) drain();
    end
    drain();
    check_buffer_free(2);

    // a long random mix at changing endpoint latency
    for (int k = 0; k < 1500; k++) begin
      if (k % 100 == 0) ep_delay = 2 + $urandom_range(150);
      mixed_read(8'($urandom_range(7)), $urandom_range(NUM_ROOT_PORTS - 1));
      if (k % 250 == 249) wait_cycles($urandom_range(400));
    end
    drain();
    check_buffer_free(5);
    if (buffered_allocs < 20 * TAGS)
      fail($sformatf("%0d buffered allocations, too few to wrap the ring", buffered_allocs));
    if (ring_peak < TAGS) fail($sformatf("at most %0d reservations held at once", ring_peak));
  endtask

  // completions and inbound requests with a digest

  task automatic test_rd_digest();
    ep_digest = 100;
    ep_delay  = 20;

    // a read whose digest may start a beat of its own, and a one-beat read behind it
    cpu_read(8'd0, mem_addr(3, 32'h0E), 4, 4, 2'b01, READ_MEM, 2'b00);
    cpu_read(8'd2, mem_addr(3, 32'h200), 0, 4, 2'b01, READ_MEM, 2'b00);
    drain();

    // every dword offset and length up to 8 beats, streamed and buffered, each with reads behind
    for (int offset = 0; offset < 16; offset++) begin
      for (int len = 0; len < 8; len++) begin
        int          port;
        logic [63:0] base;
        port = (offset + len) % NUM_ROOT_PORTS;
        base = mem_addr(port, 32'h1000 * offset + 32'h100 * len);
        cpu_read(8'(len), base + 64'(4 * offset), len, 4, 2'b01, READ_MEM, 2'b00);
        cpu_read(8'(len), base + 64'h80 + 64'(4 * offset), len, 4, 2'b01, READ_MEM, 2'b00);
        cpu_read(8'(8 + len), base + 64'hC0 + 64'(4 * (offset % 4)), len % 4, 2, 2'b01, READ_MEM,
                 2'b00);
        cpu_read(8'(8 + len), base + 64'hE0, 0, 4, 2'b01, READ_MEM, 2'b00);
      end
      if (offset % 4 == 3) drain();
    end

    // configuration writes and reads, each read followed by a memory read
    for (int k = 0; k < 16; k++) begin
      single_write(8'(k % 4), ecam_addr(sec_bus_of(k % 8), 0, 0, 12'h100 + 12'(4 * k)),
                   32'hC0DE_0000 + 32'(k), 4'hF, EXPECT_CFG, 2'b00, k % 8, 0);
    end
    drain();
    for (int k = 0; k < 16; k++) begin
      cpu_read(8'(k % 4), ecam_addr(sec_bus_of(k % 8), 0, 0, 12'h100 + 12'(4 * k)), 0, 2, 2'b01,
               READ_REPLICATE, 2'b00, 32'hC0DE_0000 + 32'(k));
      cpu_read(8'(4 + k % 4), mem_addr(k % 8, 32'h4_0000 + 32'h40 * k), k % 3, 4, 2'b01, READ_MEM,
               2'b00);
    end
    drain();
    if (digests_alone == 0 || digests == digests_alone)
      fail($sformatf("%0d digests, %0d of them in a beat of their own", digests, digests_alone));
  endtask

  task automatic test_in_digest();
    in_digest   = 100;
    mem_b_delay = 10;
    for (int k = 0; k < 160; k++) begin
      int          src;
      int          dwords;
      logic [63:0] addr;
      src = k % NUM_ROOT_PORTS;
      dwords = 1 + $urandom_range((k % 4 == 0) ? 127 : 8);
      addr   = ((k % 2 == 0) ? 64'h0000_0000_2000_0000 : 64'h0000_0001_2000_0000) +
          64'(k) * 64'h1000 + 64'(4 * $urandom_range(1023));
      if ((addr & 64'hFFF) + 64'(4 * dwords) > 64'h1000) addr = addr & ~64'hFFF;
      dma_write(src, addr, dwords, 4'hF << $urandom_range(3), 4'hF >> $urandom_range(3), {
                sec_bus_of(src), 8'h00}, 1'b0);
      if (k % 3 == 0) begin
        dma_read(src, addr ^ 64'h0000_0000_0010_0000, 1 + $urandom_range(31), 4'hF,
                 4'hF >> $urandom_range(3), {sec_bus_of(src), 8'h00}, 8'(k), 1'b0);
      end
      // msi writes of devices, and of the block coming back from output 8
      if (k % 4 == 0)
        dma_write(src, 64'h0000_0000_FEE0_0000 + 64'(16 * src), 1, 4'hF, 4'h0, {
                  sec_bus_of(src), 8'h00}, 1'b0);
      if (k % 5 == 0)
        dma_write(HOST_PORT, 64'h0000_0000_FEE0_1000 + 64'(16 * k), 1, 4'hF, 4'h0, 16'h0000, 1'b0);
      if (k % 6 == 0) random_read(8'($urandom_range(7)), src, 7);
    end
    drain();
    if (digests_alone == 0 || digests == digests_alone)
      fail($sformatf("%0d digests, %0d of them in a beat of their own", digests, digests_alone));
  endtask

  task automatic test_decerr();
    logic [127:0] data[$];
    logic [ 15:0] strb[$];
    blocked = 8'h40;
    // unmapped addresses
    cpu_read(8'd1, UNMAPPED, 3, 4, 2'b01, READ_ERROR, 2'b11);
    data = '{128'h1, 128'h2};
    strb = '{16'hFFFF, 16'hFFFF};
    cpu_write(8'd1, UNMAPPED + 64'h100, 1, 4, 2'b01, data, strb, EXPECT_NONE, 2'b11);
    // a contained port
    cpu_read(8'd2, mem_addr(6, 32'h100), 1, 4, 2'b01, READ_ERROR, 2'b10);
    cpu_write(8'd2, mem_addr(6, 32'h100), 1, 4, 2'b01, data, strb, EXPECT_NONE, 2'b00);
    cpu_read(8'd2, ecam_addr(sec_bus_of(6), 0, 0, 12'h0), 0, 2, 2'b01, READ_REPLICATE, 2'b00,
             32'hFFFF_FFFF);
    // configuration space that no port forwards
    cpu_read(8'd3, ecam_addr(8'hF0, 0, 0, 12'h0), 0, 2, 2'b01, READ_REPLICATE, 2'b00,
             32'hFFFF_FFFF);
    cpu_read(8'd3, ecam_addr(sec_bus_of(1), 5'd3, 0, 12'h0), 0, 2, 2'b01, READ_REPLICATE, 2'b00,
             32'hFFFF_FFFF);
    single_write(8'd3, ecam_addr(8'hF0, 0, 0, 12'h4), 32'h1, 4'hF, EXPECT_NONE, 2'b00);
    single_write(8'd3, ecam_addr(sec_bus_of(1), 5'd3, 0, 12'h4), 32'h1, 4'hF, EXPECT_NONE, 2'b10);
    cpu_read(8'd3, ecam_addr(sec_bus_of(1), 0, 0, 12'h0), 1, 4, 2'b01, READ_ERROR, 2'b10);
    // register window and bus 0 configuration space
    single_write(8'd4, REG_BASE + 64'h20, 32'hCAFE_F00D, 4'hF, EXPECT_NONE, 2'b00);
    cpu_read(8'd4, REG_BASE + 64'h20, 0, 2, 2'b01, READ_REPLICATE, 2'b00, 32'hCAFE_F00D);
    single_write(8'd4, ecam_addr(0, 5'd2, 0, 12'h18), 32'h0003_0201, 4'h7, EXPECT_NONE, 2'b00);
    cpu_read(8'd4, ecam_addr(0, 5'd2, 0, 12'h18), 0, 2, 2'b01, READ_REPLICATE, 2'b00,
             32'h0003_0201);
    single_write(8'd4, REG_BASE + 64'h8000, 32'h1, 4'hF, EXPECT_NONE, 2'b10);
    cpu_read(8'd4, REG_BASE + 64'h8004, 0, 2, 2'b01, READ_ERROR, 2'b10);
    cpu_read(8'd4, REG_BASE + 64'h24, 1, 2, 2'b01, READ_ERROR, 2'b10);
    // wider than one dword
    cpu_read(8'd4, REG_BASE + 64'h20, 0, 3, 2'b01, READ_ERROR, 2'b10);
    cpu_read(8'd4, ecam_addr(0, 5'd2, 0, 12'h18), 0, 3, 2'b01, READ_ERROR, 2'b10);
    // ordinary traffic to the other ports carries on
    for (int k = 0; k < 20; k++) begin
      random_read(8'd5, k % 6, 15);
      random_write(8'd5, k % 6, 1'b0, 15, 0);
    end
    drain();
    if (discards != 1 || port_discards[6] != 1)
      fail($sformatf(
           "%0d discards counted, %0d of them at the contained port", discards, port_discards[6]));
    blocked = '0;
  endtask

  // A burst to a blocked port, of random shape and strobes. Returns the
  // memory writes it would have made, each of which must be counted.
  task automatic blocked_write(input logic [7:0] id, input int port, input int max_len,
                               output int count);
    logic       [ 63:0] addr;
    logic       [127:0] data  [$];
    logic       [ 15:0] strb  [$];
    mem_write_t         writes[$];
    int                 len;
    int                 size;
    logic       [  1:0] burst;
    int                 style;
    size = ($urandom_range(3) == 0) ? $urandom_range(3) : 4;
    burst = 2'($urandom_range(2));
    style = $urandom_range(3);
    len = (burst == 2'b10) ? (2 << $urandom_range(3)) - 1 : $urandom_range(max_len);
    addr = ($urandom_range(1) != 0) ? pref_addr(port, $urandom_range(32'hFFFF)) :
        mem_addr(port, $urandom_range(32'hFFFF));
    addr = addr & ~((64'd1 << size) - 1);
    if ((addr & 64'hFFF) + 64'((len + 1) << size) > 64'h1000) addr = addr & ~64'hFFF;
    for (int beat = 0; beat <= len; beat++) begin
      logic [127:0] value;
      for (int k = 0; k < 4; k++) value[32*k+:32] = $urandom;
      data.push_back(value);
      strb.push_back(random_strobe(
                     style, beat_lanes(beat_address(addr, len, size, burst, beat), size)));
    end
    split_write(addr, len, size, burst, data, strb, writes);
    count = writes.size();
    cpu_write(id, addr, len, size, burst, data, strb, EXPECT_NONE, 2'b00, port);
  endtask

  task automatic test_wr_blocked();
    int expected[NUM_ROOT_PORTS];
    int count;
    logic [127:0] data[$];
    logic [15:0] strb[$];
    mem_write_t writes[$];
    voq_ready_rate = 70;
    blocked = 8'h44;

    // bursts of every shape to ports 2 and 6 among writes that go through
    for (int k = 0; k < 160; k++) begin
      int port;
      port = (k % 2 == 0) ? 2 : 6;
      blocked_write(8'($urandom_range(7)), port, 40, count);
      expected[port] += count;
      if (k % 4 == 0)
        random_write(8'($urandom_range(7)), (k % 8 == 0) ? 1 : 5, 1'($urandom_range(1)), 20,
                     $urandom_range(3));
      if (k % 20 == 0) wait_cycles(40);
    end

    // cut at 512-byte boundaries, and a burst with no strobe set
    for (int beat = 0; beat < 64; beat++) begin
      data.push_back({4{$urandom}});
      strb.push_back(16'hFFFF);
    end
    split_write(mem_addr(2, 32'h1F8), 63, 4, 2'b01, data, strb, writes);
    expected[2] += writes.size();
    cpu_write(8'd3, mem_addr(2, 32'h1F8), 63, 4, 2'b01, data, strb, EXPECT_NONE, 2'b00, 2);
    for (int beat = 0; beat < 64; beat++) strb[beat] = '0;
    cpu_write(8'd3, mem_addr(6, 32'h400), 63, 4, 2'b01, data, strb, EXPECT_NONE, 2'b00, 6);
    drain();
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      if (port_discards[port] != expected[port])
        fail($sformatf(
             "%0d discards counted at port %0d, expected %0d",
             port_discards[port],
             port,
             expected[port]
             ));
    end
    if (expected[2] < 200 || expected[6] < 200) fail("too few dropped writes");

    // Port 3 is blocked for a while under a stream of writes with input 8
    // slowed. Each write reaches input 8 or is counted here, never both.
    blocked = '0;
    loose_port = 3;
    voq_ready_rate = 15;
    expected[3] = 0;
    for (int k = 0; k < 200; k++) begin
      blocked_write(8'($urandom_range(7)), 3, 3, count);
      expected[3] += count;
      if (k % 4 == 0) random_write(8'($urandom_range(7)), 4, 1'b0, 3, 0);
    end
    wait_cycles(150);
    blocked[3] = 1'b1;
    wait_cycles(1500);
    blocked[3] = 1'b0;
    drain();
    if (port_discards[3] + loose_seen != expected[3])
      fail($sformatf(
           "port 3: %0d writes reached input 8 and %0d were counted, expected %0d in all",
           loose_seen,
           port_discards[3],
           expected[3]
           ));
    if (port_discards[3] == 0 || loose_seen == loose_blocked || loose_blocked == 0)
      fail($sformatf(
           "port 3 closed outside the stream: %0d counted, %0d reached input 8, %0d while blocked",
           port_discards[3],
           loose_seen,
           loose_blocked
           ));
    $display("port 3: %0d counted, %0d reached input 8, %0d of them while blocked",
             port_discards[3], loose_seen, loose_blocked);
    loose_port = -1;
  endtask

  task automatic test_cfg();
    ep_delay = 10;
    for (int k = 0; k < 24; k++) begin
      int port;
      logic [7:0] bus;
      logic [31:0] value;
      port  = k % 8;
      bus   = sec_bus_of(port) + 8'(k / 8);
      value = $urandom;
      single_write(8'(k % 4), ecam_addr(bus, 0, 3'(k % 2), 12'h100 + 12'(4 * k)), value, 4'hF,
                   EXPECT_CFG, 2'b00, port, bus != sec_bus_of(port));
      drain();
      cpu_read(8'(k % 4), ecam_addr(bus, 0, 3'(k % 2), 12'h100 + 12'(4 * k)), 0, 2, 2'b01,
               READ_REPLICATE, 2'b00, value);
    end
    drain();
    ep_status = CPL_UR;
    cpu_read(8'd1, ecam_addr(sec_bus_of(2), 0, 0, 12'h8), 0, 2, 2'b01, READ_REPLICATE, 2'b00,
             32'hFFFF_FFFF);
    single_write(8'd1, ecam_addr(sec_bus_of(2), 0, 0, 12'h8), 32'h5, 4'hF, EXPECT_CFG, 2'b10, 2);
    cpu_read(8'd2, mem_addr(3, 32'h40), 3, 4, 2'b01, READ_ERROR, 2'b10);
    drain();
    ep_status = CPL_CA;
    cpu_read(8'd2, mem_addr(4, 32'h40), 0, 4, 2'b01, READ_ERROR, 2'b10);
    drain();
    ep_status = CPL_SC;
    ep_poison = 1'b1;
    cpu_read(8'd2, mem_addr(4, 32'h80), 0, 4, 2'b01, READ_ERROR, 2'b10);
    drain();
    ep_poison = 1'b0;
    if (err_count[ERR_POISONED] != 1) fail("poisoned completion not reported");
  endtask

  // a configuration write that waits long for its completion holds back only its own id
  task automatic test_b_order();
    int waited;
    ep_delay = 1500;
    single_write(8'd1, ecam_addr(sec_bus_of(2), 0, 0, 12'h100), 32'h1234, 4'hF, EXPECT_CFG, 2'b00,
                 2);
    wait_cycles(50);
    single_write(8'd2, mem_addr(3, 32'h80), 32'h5678, 4'hF, EXPECT_MEM, 2'b00, 3);
    single_write(8'd1, mem_addr(3, 32'hC0), 32'h9ABC, 4'hF, EXPECT_MEM, 2'b00, 3);
    waited = 0;
    while (exp_b[2].size() != 0 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    if (exp_b[2].size() != 0) fail("write of id 2 waited behind a configuration write of id 1");
    if (exp_b[1].size() != 2) fail("write responses of id 1 left out of order or too early");
    drain();
  endtask

  task automatic test_timeout();
    int seen;
    ep_drop = 1;
    cpu_read(8'd1, mem_addr(1, 32'h200), 7, 4, 2'b01, READ_ERROR, 2'b10);
    cpu_read(8'd1, mem_addr(2, 32'h400), 3, 4, 2'b01, READ_ERROR, 2'b10);
    cpu_read(8'd2, ecam_addr(sec_bus_of(3), 0, 0, 12'h0), 0, 2, 2'b01, READ_REPLICATE, 2'b00,
             32'hFFFF_FFFF);
    single_write(8'd3, ecam_addr(sec_bus_of(4), 0, 0, 12'h10), 32'h77, 4'hF, EXPECT_CFG, 2'b10, 4);
    while (cpu_reads_seen + cpu_cfg_reads_seen < 3 || wr_tlps_seen < 1) @(posedge clk);
    wait_cycles(100);
    expire_busy_tags();
    drain();
    // a late completion for an ended tag is unexpected and dropped
    ep_drop = 0;
    if (ended_drops != 0) fail($sformatf("%0d requests dropped in the bridge", ended_drops));
    while (dropped_q.size() != 0) begin
      tlp_t late;
      late = dropped_q.pop_front();
      if (late.kind() == TYPE_MEM) endpoint_read(late, port_of_addr(late.address()));
    end
    drain();
    if (err_count[ERR_UNEXPECTED_CPL] == 0 || unexpected_cpls == 0)
      fail("late completions were not reported as unexpected");
    // a request whose tag ends while it waits in the bridge never enters the host input
    voq_ready_rate = 0;
    ep_drop = 1;
    seen = voq_tlps;
    single_write(8'd3, ecam_addr(sec_bus_of(5), 0, 0, 12'h10), 32'h78, 4'hF, EXPECT_NONE, 2'b10, 5);
    while (tag_busy == 0) @(posedge clk);
    wait_cycles(5);
    expire_busy_tags();
    wait_cycles(20);
    voq_ready_rate = 100;
    drain();
    if (voq_tlps != seen) fail("request of an ended tag entered the host input");
    if (ended_drops != 1)
      fail($sformatf("%0d requests of ended tags counted, expected 1", ended_drops));
    ep_drop = 0;
  endtask

  task automatic test_in_write();
    mem_aw_rate = 50;
    mem_w_rate  = 60;
    mem_b_delay = 20;
    reasm_rate  = 80;
    for (int k = 0; k < 300; k++) begin
      int src;
      int dwords;
      logic [63:0] addr;
      src = $urandom_range(7);
      dwords = 1 + $urandom_range(127);
      addr   = 64'h0000_0001_0000_0000 + 64'(src) * 64'h10_0000 + 64'(4 * k) * 64'h200 +
          64'(4 * $urandom_range(120));
      if ((addr & 64'hFFF) + 64'(4 * dwords) > 64'h1000) addr = addr & ~64'hFFF;
      dma_write(src, addr, dwords, 4'hF << $urandom_range(3), 4'hF >> $urandom_range(3), {
                sec_bus_of(src), 8'h00}, 1'b0);
      if (k % 5 == 0) begin
        dma_read(src, addr, 1 + $urandom_range(15), 4'hF, 4'hF, {sec_bus_of(src), 8'h00}, 8'(k),
                 1'b0);
      end
      if (k % 7 == 0) random_read(8'($urandom_range(7)), src, 7);
    end
    drain();
    // a completion right behind a write of its input, with a slow b
    mem_aw_rate = 100;
    mem_w_rate  = 100;
    mem_b_delay = 300;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      dma_write(port, 64'h0000_0001_8000_0000 + 64'(port) * 64'h1000, 4, 4'hF, 4'hF, {
                sec_bus_of(port), 8'h00}, 1'b0);
      wait_cycles(20);
      random_read(8'(port), port, 3);
      wait_cycles(400);
    end
    drain();
    // requester ids that no bus range claims, as before enumeration, still take their input's id
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      dma_write(port, 64'h0000_0001_9000_0000 + 64'(port) * 64'h1000, 8, 4'hF, 4'hF, 16'h0000,
                1'b0);
    end
    drain();
  endtask

  task automatic test_in_read();
    mem_r_rate = 70;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      port_mps[port]    = wk_mps_e'($urandom_range(2));
      port_rcb128[port] = 1'($urandom_range(1));
      port_ido_cpl[port] = port != 5;
    end
    for (int k = 0; k < 200; k++) begin
      int src;
      int dwords;
      logic [63:0] addr;
      logic [3:0] first_be;
      logic [3:0] last_be;
      logic [15:0] rid;
      src      = $urandom_range(7);
      dwords   = ($urandom_range(3) == 0) ? 1 + $urandom_range(1023) : 1 + $urandom_range(64);
      addr     = 64'h0000_0002_0000_0000 + 64'(k) * 64'h2000 + 64'(4 * $urandom_range(1023));
      first_be = ($urandom_range(9) == 0 && dwords == 1) ? 4'h0 : 4'hF << $urandom_range(3);
      last_be  = (dwords == 1) ? 4'h0 : 4'hF >> $urandom_range(3);
      rid      = {sec_bus_of(src), 5'(k % 32), 3'd0};
      dma_read(src, addr, dwords, first_be, last_be, rid, 8'(k), 1'($urandom_range(1)),
               1'($urandom_range(1)));
      if (k % 4 == 0) wait_cycles($urandom_range(200));
      // cpu traffic shares the host input with the completions
      if (k % 2 == 0) begin
        random_write(8'($urandom_range(3)), $urandom_range(7), 1'b0, 15, 0);
        random_read(8'($urandom_range(3)), $urandom_range(7), 15);
      end
    end
    // reads of nearly 4 KB that cross a page at every offset
    for (int k = 0; k < 32; k++) begin
      logic [63:0] addr;
      addr = 64'h0000_0002_1000_0000 + 64'(k) * 64'h4000 + 64'(16 * k) + 64'h1000 - 64'(128 * k);
      dma_read(k % 8, addr, 1024 - $urandom_range(63), 4'hF << $urandom_range(3),
               4'hF >> $urandom_range(3), {sec_bus_of(k % 8), 8'h18}, 8'(k), 1'b0);
    end
    drain();
    if (ar_count < 232) fail("manager issued too few reads");
    if (max_b_latency > 3000) fail($sformatf("cpu write answered after %0d cycles", max_b_latency));
  endtask

  // reads of one mps and one dword more at every dword offset around the rcb, each
  // port at its own mps and rcb
  task automatic test_in_read_whole();
    int expected;
    int start;
    mem_r_rate = 80;
    start = in_cpls;
    expected = 0;
    for (int port = 0; port < 6; port++) begin
      port_mps[port]    = wk_mps_e'(port / 2);
      port_rcb128[port] = 1'(port % 2);
    end
    for (int port = 0; port < 6; port++) begin
      int mps_dwords;
      int rcb_dwords;
      mps_dwords = 32 << (port / 2);
      rcb_dwords = 16 << (port % 2);
      for (int offset = 0; offset < rcb_dwords + 4; offset++) begin
        logic [63:0] addr;
        logic [15:0] rid;
        addr = 64'h0000_0002_2000_0000 + 64'(port) * 64'h10_0000 + 64'(offset) * 64'h2000 +
            64'(4 * offset);
        rid = {sec_bus_of(port), 5'(offset % 32), 3'd0};
        dma_read(port, addr, mps_dwords, 4'hF, 4'hF, rid, 8'(4 * offset), 1'b0);
        dma_read(port, addr + 64'h1000, mps_dwords, 4'hC, 4'h3, rid, 8'(4 * offset + 1), 1'b0);
        dma_read(port, addr + 64'h800, mps_dwords + 1, 4'hF, 4'hF, rid, 8'(4 * offset + 2), 1'b0);
        expected += 4;
        if (offset % 4 == 0) wait_cycles($urandom_range(100));
      end
      drain();
    end
    if (in_cpls - start != expected)
      fail($sformatf("%0d completions for reads that need %0d", in_cpls - start, expected));
  endtask

  // inbound reads from every port with a memory that reorders and interleaves ids,
  // including errors and reads that cross 4 KB
  task automatic test_in_reorder();
    mem_reorder = 1;
    mem_r_rate = 80;
    mem_slverr_base = 64'h0000_0003_0000_5000;
    mem_decerr_base = 64'h0000_0003_0000_9000;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      port_mps[port]    = wk_mps_e'($urandom_range(2));
      port_rcb128[port] = 1'($urandom_range(1));
    end
    for (int k = 0; k < 160; k++) begin
      int src;
      int dwords;
      logic [63:0] addr;
      src    = (k % 16 < 8) ? k % 8 : $urandom_range(7);
      dwords = ($urandom_range(2) == 0) ? 1 + $urandom_range(1023) : 1 + $urandom_range(48);
      addr   = 64'h0000_0002_4000_0000 + 64'(k) * 64'h2000 + 64'(4 * $urandom_range(1023));
      dma_read(src, addr, dwords, 4'hF << $urandom_range(3),
               (dwords == 1) ? 4'h0 : 4'hF >> $urandom_range(3), {sec_bus_of(src), 5'(k % 32), 3'd0
               }, 8'(k), 1'b0, 1'($urandom_range(1)));
      if (k % 8 == 0) wait_cycles($urandom_range(100));
    end
    for (int k = 0; k < 4; k++) begin
      dma_read(2 * k, 64'h0000_0003_0000_4F00 + 64'(16 * k), 128, 4'hF, 4'hF, {
               sec_bus_of(2 * k), 8'h08}, 8'(200 + k), 1'b0);
      dma_read(2 * k + 1, 64'h0000_0003_0000_9000 + 64'(256 * k), 8, 4'hF, 4'hF, {
               sec_bus_of(2 * k + 1), 8'h00}, 8'(210 + k), 1'b0);
    end
    drain();
    if (in_errors != 8) fail($sformatf("%0d error completions, 8 expected", in_errors));
    $display("in_reorder: %0d beats with a choice of ids, at most %0d bursts outstanding",
             mr_choices, mr_most);
    if (mr_most < 2) fail("no read was issued while another was outstanding");
  endtask

  // longest run of cycles in which output 8 waited in the middle of a completion
  int cpl_wait;
  int cpl_wait_longest;

  always @(posedge clk) begin
    if (!rst_n || !(from_reasm.valid && !from_reasm.ready && from_reasm.meta.cls == CLS_CPL)) begin
      cpl_wait = 0;
    end else begin
      cpl_wait++;
      if (cpl_wait > cpl_wait_longest) cpl_wait_longest = cpl_wait;
    end
  end

  // b responses counted over every write id
  function automatic int answered_writes();
    int total = 0;
    for (int id = 0; id < NUM_PORTS; id++) total += b_count[id];
    return total;
  endfunction

  // a cpu that stops taking R in the middle of its data holds back no dma write, and
  // output 8 never waits long in the middle of a completion
  task automatic test_r_stall();
    int writes;
    // completions of up to 512 bytes, 33 beats each, started on a late host_ready
    ep_cpl_blocks = 8;
    ready_lag = 10;
    for (int k = 0; k < 8; k++)
      cpu_read(8'(k), mem_addr(k, 32'h3000), 255, 4, 2'b01, READ_MEM, 2'b00);
    wait_cycles(400);
    cpu_rready_rate = 0;
    wait_cycles(1000);
    cpl_wait_longest = 0;
    writes = -answered_writes();
    for (int k = 0; k < 60; k++) begin
      dma_write(k % 8, 64'h0000_0005_2000_0000 + 64'(k) * 64'h1000, 32, 4'hF, 4'hF, {
                sec_bus_of(k % 8), 8'h10}, 1'b0);
    end
    wait_cycles(4000);
    writes += answered_writes();
    if (writes != 60) fail($sformatf("%0d of 60 writes answered while R was stalled", writes));
    if (r_outstanding == 0) fail("the reads finished while R was stalled");
    if (cpl_wait_longest > 64)
      fail($sformatf("output 8 waited %0d cycles inside a completion", cpl_wait_longest));
    cpu_rready_rate = 100;
    drain();
  endtask

  // msi writes enter input 8 unchanged and in order while cpu requests and inbound read
  // completions compete for it, and msi writes released at output 8 reach host memory
  task automatic test_msi();
    for (int k = 0; k < 40; k++) begin
      tlp_t tlp;
      logic [7:0] data[$];
      int src;
      src = k % NUM_ROOT_PORTS;
      for (int b = 0; b < 4; b++) data.push_back(8'($urandom));
      tlp = make_mem_request(1'b1, 64'h0000_0000_FEE0_0000 + 64'(16 * src), 1, 4'hF, 4'h0, 16'h0000,
                             8'h00, 1'b0, data);
      tlp.meta = '0;
      tlp.meta.dest = PORT_W'(HOST_PORT);
      tlp.meta.cls = CLS_P;
      tlp.meta.src = PORT_W'(src);
      msi_q.push_back(tlp);
      if (k % 4 == 0) begin
        random_write(8'($urandom_range(3)), $urandom_range(7), 1'b0, 15, 0);
        random_read(8'($urandom_range(3)), $urandom_range(7), 15);
        dma_read(src, 64'h0000_0002_6000_0000 + 64'(k) * 64'h1000, 64, 4'hF, 4'hF, {
                 sec_bus_of(src), 8'h20}, 8'(k), 1'b0);
      end
      dma_write(HOST_PORT, 64'h0000_0000_FEE0_1000 + 64'(16 * k), 1, 4'hF, 4'h0, 16'h0000, 1'b0);
    end
    drain();
    if (msi_seen != 40) fail($sformatf("%0d of 40 msi writes entered the host input", msi_seen));
  endtask

  // a held AR channel with output 8 deciding on a late host_ready still lets every
  // dma write through
  task automatic test_in_ar_lag();
    int writes;
    ready_lag   = 10;
    mem_ar_rate = 0;
    for (int k = 0; k < 60; k++) begin
      dma_read(k % 8, 64'h0000_0005_4000_0000 + 64'(k) * 64'h1000, 1, 4'hF, 4'h0, {
               sec_bus_of(k % 8), 8'h00}, 8'(k), 1'b0);
    end
    wait_cycles(300);
    for (int k = 0; k < 60; k++) begin
      dma_write((k + 3) % 8, 64'h0000_0005_5000_0000 + 64'(k) * 64'h1000, 16, 4'hF, 4'hF, {
                sec_bus_of((k + 3) % 8), 8'h10}, 1'b0);
    end
    wait_cycles(4000);
    writes = answered_writes();
    if (writes != 60) fail($sformatf("%0d of 60 writes answered while reads were stalled", writes));
    mem_ar_rate = 100;
    drain();
  endtask

  // 24 reads of 64 bytes from every port wait while AR is held, as output 8 releases them
  task automatic test_in_ar_many();
    int writes;
    ready_lag   = 10;
    mem_ar_rate = 0;
    for (int k = 0; k < 24; k++) begin
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        dma_read(port, 64'h0000_0005_6000_0000 + 64'(port) * 64'h10_0000 + 64'(k) * 64'h80, 16,
                 4'hF, 4'hF, {sec_bus_of(port), 8'h00}, 8'(k), 1'b0);
      end
    end
    wait_cycles(300);
    for (int k = 0; k < 64; k++) begin
      dma_write(k % 8, 64'h0000_0005_7000_0000 + 64'(k) * 64'h80, 16, 4'hF, 4'hF, {
                sec_bus_of(k % 8), 8'h10}, 1'b0);
    end
    wait_cycles(4000);
    writes = answered_writes();
    if (writes != 64) fail($sformatf("%0d of 64 writes answered while reads were stalled", writes));
    mem_ar_rate = 100;
    drain();
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  // r beats taken and cycles from the first ar to the last r beat, for the busy share
  longint r_beats_taken;
  longint r_first_ar;
  longint r_last_beat;

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready && r_first_ar == 0) r_first_ar = cycle;
    if (rst_n && m_axi_rvalid && m_axi_rready) begin
      r_beats_taken++;
      r_last_beat = cycle;
    end
  end

  // Reads of all eight inputs outstanding together under a memory that answers
  // after a few hundred cycles, reorders ids and interleaves their beats.
  task automatic test_in_interleave();
    mem_reorder   = 1'b1;
    mem_r_latency = 300;
    mem_r_jitter  = 200;
    scrub_period  = 256;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      port_mps[port]    = wk_mps_e'(port % 3);
      port_rcb128[port] = 1'(port % 2);
    end
    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        dma_read(port, 64'h0000_0006_0000_0000 + 64'(port) * 64'h10_0000 + 64'(round) * 64'h1000,
                 1024, 4'hF, 4'hF, {sec_bus_of(port), 8'h00}, 8'(round), 1'b0);
      end
    end
    drain();
    if (mr_ids_most < 4)
      fail($sformatf("4 KB reads of at most %0d inputs outstanding", mr_ids_most));
    $display("in_interleave: 4 KB reads of %0d inputs outstanding, %0d beats interleaved",
             mr_ids_most, mr_interleaved);
    $display("in_interleave: r busy %0d of %0d cycles from the first ar", r_beats_taken,
             r_last_beat - r_first_ar + 1);

    // many short reads per input keep reads of all eight outstanding
    mr_ids_most = 0;
    for (int k = 0; k < 6; k++) begin
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        dma_read(port,
                 64'h0000_0006_0800_0000 + 64'(port) * 64'h10_0000 + 64'(k) * 64'h1000 +
                 64'(4 * $urandom_range(
                 127)), 1 + $urandom_range(127), 4'hF << $urandom_range(3), 4'hF >> $urandom_range(3
                 ), {sec_bus_of(port), 8'h00}, 8'(16 + k), 1'b0);
      end
    end
    drain();
    if (mr_ids_most < 6)
      fail($sformatf("short reads of only %0d inputs outstanding together", mr_ids_most));
    if (mr_interleaved == 0) fail("the memory never interleaved beats of different ids");
    $display("in_interleave: %0d scrub slots of the dma read-data buffer, longest wait %0d cycles",
             dma_scrub_acks, dma_scrub_wait_longest);
    if (dma_scrub_acks == 0 || dma_scrub_wait_longest > 16)
      fail("the dma read-data buffer's scrubber waited too long under traffic");
  endtask

  // forget the expectations of a read whose responses are stale
  task automatic forget_read(input logic [15:0] rid, input logic [7:0] req_tag);
    if (in_cpl.exists({rid, req_tag}) && !in_cpl[{rid, req_tag}].done) begin
      in_cpl[{rid, req_tag}].done = 1'b1;
      in_reads_open--;
    end
  endtask

  // Port 3 has two reads on ar and two writes waiting for b when it closes, and
  // one more read arrives while it is closed. After it opens again its
  // endpoint reuses the tags. Port 6 reads across the whole case.
  task automatic stale_case(input int closed_cycles);
    int ars;
    int want;
    logic [15:0] rid;
    logic [63:0] base;
    rid            = {sec_bus_of(3), 8'h00};
    base           = 64'h0000_0007_0000_0000 + 64'(closed_cycles) * 64'h10_0000;
    mem_reorder    = 1'b1;
    mem_r_latency  = 100;
    mem_r_hold_ids = 32'(1) << (16 + 3);
    ars            = ar_count;
    stale_seen     = 0;
    dma_read(3, base, 128, 4'hF, 4'hF, rid, 8'd0, 1'b0);
    dma_read(3, base + 64'h1000, 64, 4'hF, 4'hF, rid, 8'd1, 1'b0);
    dma_read(6, base + 64'h2000, 256, 4'hF, 4'hF, {sec_bus_of(6), 8'h00}, 8'd0, 1'b0);
    while (ar_count - ars < 3) @(posedge clk);
    mem_b_rate = 0;
    dma_write(3, base + 64'h3000, 16, 4'hF, 4'hF, rid, 1'b0);
    dma_write(3, base + 64'h3100, 16, 4'hF, 4'hF, rid, 1'b0);
    wait_cycles(200);

    blocked[3] = 1'b1;
    forget_read(rid, 8'd0);
    forget_read(rid, 8'd1);
    wait_cycles(20);
    ars = ar_count;
    dma_read(3, base + 64'h4000, 16, 4'hF, 4'hF, rid, 8'd2, 1'b0);
    wait_cycles(closed_cycles);
    if (ar_count != ars) fail("a read taken while its port was closed was sent on ar");
    blocked[3] = 1'b0;

    dma_read(3, base + 64'h5000, 64, 4'hF, 4'hF, rid, 8'd0, 1'b0);
    dma_read(3, base + 64'h6040, 33, 4'hF, 4'hF, rid, 8'd1, 1'b0);
    wait_cycles(100);
    mem_b_rate     = 100;
    mem_r_hold_ids = '0;
    drain();

    // 32 and 16 stale beats, two stale b responses and one read dropped before ar
    want = 32 + 16 + 2 + 1;
    if (stale_seen != want)
      fail($sformatf("%0d stale responses and reads counted, %0d expected", stale_seen, want));
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  // Random DMA reads and writes of all ports, with a random port closed for a
  // random time now and then. Every read the bridge took before or during a
  // closure must give no completion. In even rounds output 8, B and R are held
  // first and the bridge settles, so the stale count of that closure is known
  // exactly. In odd rounds the port closes in mid-traffic.
  task automatic test_in_stale_random();
    int want;
    int counted_before;
    int want_b;
    int want_queued;
    int checked;
    bit exact;
    mem_reorder   = 1'b1;
    mem_r_latency = 40;
    mem_r_jitter  = 120;
    mem_b_delay   = 30;
    stale_seen    = 0;
    checked       = 0;
    for (int round = 0; round < 12; round++) begin
      int port;
      int closed;
      for (int k = 0; k < 40; k++) begin
        int src;
        int dwords;
        logic [63:0] addr;
        src = $urandom_range(NUM_ROOT_PORTS - 1);
        dwords = 1 + $urandom_range(127);
        addr = 64'h0000_0009_0000_0000 + 64'(round * 64 + k) * 64'h1000 +
            64'(4 * $urandom_range(511));
        if ($urandom_range(2) == 0)
          dma_write(src, addr, dwords, 4'hF, (dwords == 1) ? 4'h0 : 4'hF, {sec_bus_of(src), 8'h00},
                    1'b0);
        else
          dma_read(src, addr, dwords, 4'hF, (dwords == 1) ? 4'h0 : 4'hF, {sec_bus_of(src), 8'h00},
                   8'(round * 40 + k), 1'b0);
        wait_cycles($urandom_range(12));
      end
      wait_cycles($urandom_range(300));

      port = $urandom_range(NUM_ROOT_PORTS - 1);
      exact = round % 2 == 0;
      want = 0;
      want_b = 0;
      want_queued = 0;
      if (exact) begin
        reasm_pause    = 1'b1;
        mem_b_rate     = 0;
        mem_r_hold_ids = '1;
        wait_cycles(300);
        counted_before = stale_seen;
        want = dma_taken[port] - b_count[port];
        want_b = want;
        // beats still owed to reads of earlier closures are stale as well
        foreach (mar_q[i]) begin
          if (mar_q[i].id == 5'(16 + port) || mar_q[i].stale)
            want += mar_q[i].len + 1 - mar_q[i].beat;
        end
      end
      blocked[port] = 1'b1;
      foreach (mar_q[i]) if (mar_q[i].id == 5'(16 + port)) mar_q[i].stale = 1'b1;
      foreach (in_cpl[key]) begin
        if (in_cpl[key].src == port && !in_cpl[key].done && in_cpl[key].taken) begin
          forget_read(key[23:8], key[7:0]);
        end
      end
      foreach (in_reads[i]) begin
        if (in_reads[i].src == port && !in_reads[i].stale) begin
          in_reads[i].stale = 1'b1;
          if (in_reads[i].bursts == 0) begin
            want++;
            want_queued++;
          end
        end
      end
      if (exact) begin
        wait_cycles(5);
        mem_r_hold_ids = '0;
        mem_b_rate     = 100;
        wait_cycles(600);
        if (stale_seen - counted_before != want)
          fail($sformatf(
               "closure of port %0d: %0d stale counted, %0d expected (%0d b, %0d queued reads)",
               port,
               stale_seen - counted_before,
               want,
               want_b,
               want_queued
               ));
        checked++;
      end
      reasm_pause = 1'b0;
      mem_b_rate = 100;
      closed = 5 + $urandom_range(400);
      wait_cycles(closed);

      // open once output 8 is idle and the bridge has taken what it offered,
      // so that no read is taken on the edge
      reasm_pause = 1'b1;
      while (reasm_busy) @(posedge clk);
      wait_cycles(20);
      blocked[port] = 1'b0;
      wait_cycles(3);
      reasm_pause = 1'b0;
    end
    drain();
    $display("in_stale_random: %0d closures counted exactly, %0d stale in all", checked,
             stale_seen);
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  // the top bench's dma pattern: writes then reads of eight sizes at a dword
  // offset, a long unaligned read, a one-byte and a zero-length read, with RCB 128
  task automatic test_in_dma_pattern();
    int sizes[] = '{1, 2, 15, 16, 32, 50, 64, 128};
    mem_reorder = 1'b1;
    mem_r_rate  = 60;
    mem_b_rate  = 70;
    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        port_rcb128[port] = 1'(round);
        port_mps[port]    = MPS_256;
      end
      for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
        logic [63:0] base;
        logic [15:0] rid;
        base = 64'h0000_000A_0000_0000 + 64'(port) * 64'h10_0000;
        rid  = {sec_bus_of(port), 8'h00};
        foreach (sizes[i]) begin
          dma_write(port, base + 64'(1024 * i + 4 * round), sizes[i], 4'hF,
                    (sizes[i] == 1) ? 4'h0 : 4'hF, rid, 1'b0);
        end
        foreach (sizes[i]) begin
          dma_read(port, base + 64'(1024 * i + 4 * round), sizes[i], 4'hF,
                   (sizes[i] == 1) ? 4'h0 : 4'hF, rid, 8'(11 + i + 16 * round), 1'b0);
        end
        dma_read(port, base + 64'h200C, 751, 4'hE, 4'h1, rid, 8'(19 + 16 * round), 1'b0);
        dma_read(port, base + 64'h4000, 1, 4'h8, 4'h0, rid, 8'(20 + 16 * round), 1'b0);
        dma_read(port, base + 64'h5000, 1, 4'h0, 4'h0, rid, 8'(21 + 16 * round), 1'b0);
      end
      drain();
    end
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  task automatic test_in_stale_contain();
    stale_case(600);
  endtask

  task automatic test_in_stale_reset();
    stale_case(40);
    stale_case(5);
  endtask

  // one read among eight outstanding runs into a failing page and ends alone
  // Input 1 has a write waiting for a b that is held, and reads behind it.
  // Reads of the other inputs, taken after them, must reach ar and complete
  // while the reads of input 1 still wait.
  task automatic test_in_read_pass();
    int ars;
    logic [63:0] base;
    logic [15:0] rid;
    base = 64'h0000_000A_0000_0000;
    rid  = {sec_bus_of(1), 8'h00};
    // the dma read-data buffer takes no r beat before it is initialized
    wait_cycles(600);
    mem_b_rate = 0;
    dma_write(1, base, 16, 4'hF, 4'hF, rid, 1'b0);
    wait_cycles(100);
    ars = ar_count;
    dma_read(1, base + 64'h1000, 16, 4'hF, 4'hF, rid, 8'd0, 1'b0);
    dma_read(2, base + 64'h2000, 64, 4'hF, 4'hF, {sec_bus_of(2), 8'h00}, 8'd0, 1'b0);
    wait_cycles(400);
    if (ar_count - ars != 1 || !in_cpl[{sec_bus_of(2), 8'h00, 8'd0}].done)
      fail(
          $sformatf(
          "the read of input 2 did not pass the waiting read of input 1 (%0d on ar)", ar_count - ars
          ));

    // a deeper queue of waiting reads, and reads of six inputs behind them
    for (int k = 1; k < 6; k++) begin
      dma_read(1, base + 64'h1000 + 64'(k) * 64'h100, 8 + k, 4'hF, 4'hF, rid, 8'(k), 1'b0);
    end
    for (int k = 0; k < 12; k++) begin
      int src;
      src = 2 + k % 6;
      dma_read(src, base + 64'(src) * 64'h1_0000 + 64'(k) * 64'h200, 4 + 8 * k, 4'hF, 4'hF, {
               sec_bus_of(src), 8'h00}, 8'(16 + k), 1'b0);
    end
    wait_cycles(1500);
    for (int k = 0; k < 12; k++) begin
      int src;
      src = 2 + k % 6;
      if (!in_cpl[{sec_bus_of(src), 8'h00, 8'(16+k)}].done)
        fail($sformatf("read %0d of input %0d waits behind the reads of input 1", k, src));
    end
    for (int k = 0; k < 6; k++) begin
      if (in_cpl[{rid, 8'(k)}].done) fail("a read of input 1 passed its own write");
    end
    if (ar_passed == 0) fail("no read passed an older read of another input");
    mem_b_rate = 100;
    drain();
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  // A read of port 3 waits for a held b, taken behind a read of port 1 that
  // also waits for a held b, while port 3 closes and reopens 16 times. It must
  // never be sent, and a read of port 3 taken after the closures is answered
  // with its own data once the b responses return.
  task automatic test_in_stale_wrap();
    int ars;
    logic [63:0] base;
    logic [15:0] rid;
    base = 64'h0000_000B_0000_0000;
    rid  = {sec_bus_of(3), 8'h00};

    // the closures must find the write and the reads already taken by the manager
    while (!init_done) @(posedge clk);
    stale_seen = 0;
    mem_b_rate = 0;
    dma_write(1, base, 16, 4'hF, 4'hF, {sec_bus_of(1), 8'h00}, 1'b0);
    dma_write(3, base + 64'h100, 16, 4'hF, 4'hF, rid, 1'b0);
    wait_cycles(50);
    ars = ar_count;
    dma_read(1, base + 64'h1000, 32, 4'hF, 4'hF, {sec_bus_of(1), 8'h00}, 8'd0, 1'b0);
    dma_read(3, base + 64'h2000, 32, 4'hF, 4'hF, rid, 8'd0, 1'b0);
    wait_cycles(100);
    for (int closure = 0; closure < 16; closure++) begin
      blocked[3] = 1'b1;
      if (closure == 0) begin
        forget_read(rid, 8'd0);
        foreach (in_reads[i]) if (in_reads[i].src == 3) in_reads[i].stale = 1'b1;
      end
      wait_cycles(8);
      blocked[3] = 1'b0;
      wait_cycles(8);
    end
    dma_read(3, base + 64'h3000, 32, 4'hF, 4'hF, rid, 8'd0, 1'b0);
    wait_cycles(100);
    if (ar_count != ars) fail("a read was sent before the b it waits for");
    mem_b_rate = 100;
    drain();
    if (ar_count - ars != 2)
      fail($sformatf(
           "%0d reads sent on ar, the read of port 1 and the one taken after the closures expected",
           ar_count - ars
           ));
    // the stale b of port 3 and its read dropped before ar
    if (stale_seen != 2)
      fail($sformatf("%0d stale responses and reads counted, 2 expected", stale_seen));
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  // Completions of port 5 wait in the bridge with input 8 stalled while port 5
  // closes and reopens. None may enter input 8 after the reopening, and a
  // completion of port 6 waiting with them still arrives.
  task automatic test_in_stale_held();
    logic [63:0] base;
    logic [15:0] rid;
    base = 64'h0000_000C_0000_0000;
    rid = {sec_bus_of(5), 8'h00};
    stale_seen = 0;
    wait_cycles(600);
    voq_ready_rate = 0;
    dma_read(5, base, 16, 4'hF, 4'hF, rid, 8'd0, 1'b0);
    dma_read(5, base + 64'h1000, 8, 4'hF, 4'hF, rid, 8'd1, 1'b0);
    dma_read(6, base + 64'h2000, 8, 4'hF, 4'hF, {sec_bus_of(6), 8'h00}, 8'd0, 1'b0);
    wait_cycles(800);
    blocked[5] = 1'b1;
    forget_read(rid, 8'd0);
    forget_read(rid, 8'd1);
    wait_cycles(40);
    blocked[5] = 1'b0;
    wait_cycles(20);
    voq_ready_rate = 100;
    drain();
    if (stale_seen != 2) fail($sformatf("%0d stale completions counted, 2 expected", stale_seen));
    if (cpl_discarded != 0) fail("a completion entered input 8 while its port was closed");
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  task automatic test_in_error_one();
    mem_reorder     = 1'b1;
    mem_r_latency   = 150;
    mem_r_jitter    = 100;
    mem_slverr_base = 64'h0000_0008_0050_5000;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      dma_read(
          port,
          (port == 5) ? 64'h0000_0008_0050_4E00 : 64'h0000_0008_0000_0000 + 64'(port) * 64'h10_0000,
          256, 4'hF, 4'hF, {sec_bus_of(port), 8'h00}, 8'd7, 1'b0);
    end
    drain();
    if (in_errors != 1) fail($sformatf("%0d error completions, 1 expected", in_errors));
    if (abort_events.size() != 1 || err_count[ERR_COMPLETER_ABORT] != 0)
      fail($sformatf(
           "%0d completer abort events", abort_events.size() + err_count[ERR_COMPLETER_ABORT]));
    if (in_reads_open != 0) fail($sformatf("%0d reads never answered", in_reads_open));
  endtask

  task automatic test_in_error();
    mem_slverr_base = 64'h0000_0003_0000_5000;
    mem_decerr_base = 64'h0000_0003_0000_9000;
    for (int k = 0; k < 6; k++) begin
      dma_read(k, 64'h0000_0003_0000_5000 + 64'(256 * k), 16, 4'hF, 4'hF, {sec_bus_of(k), 8'h00},
               8'(k), 1'b0);
      dma_read(k, 64'h0000_0003_0000_9000 + 64'(256 * k), 8, 4'hF, 4'hF, {sec_bus_of(k), 8'h00},
               8'(16 + k), 1'b0);
    end
    // reads that run from good memory into a failing page
    dma_read(1, 64'h0000_0003_0000_4F00, 128, 4'hF, 4'hF, {sec_bus_of(1), 8'h08}, 8'd40, 1'b0);
    dma_read(2, 64'h0000_0003_0000_8E00, 256, 4'hF, 4'hF, {sec_bus_of(2), 8'h08}, 8'd41, 1'b0);
    dma_write(3, 64'h0000_0003_0000_5400, 8, 4'hF, 4'hF, {sec_bus_of(3), 8'h00}, 1'b0);
    dma_write(3, 64'h0000_0003_0000_9400, 8, 4'hF, 4'hF, {sec_bus_of(3), 8'h00}, 1'b0);
    drain();
    if (in_errors != 14) fail($sformatf("%0d error completions", in_errors));
    if (abort_events.size() != 7 || err_count[ERR_COMPLETER_ABORT] != 1 ||
        err_count[ERR_UNSUPPORTED] != 8)
      fail($sformatf(
           "error events: %0d and %0d completer abort, %0d unsupported",
           abort_events.size(),
           err_count[ERR_COMPLETER_ABORT],
           err_count[ERR_UNSUPPORTED]
           ));
  endtask

  // a stalled read address channel holds back neither writes nor completions
  task automatic test_in_ar_stall();
    int writes;
    mem_ar_rate = 0;
    for (int k = 0; k < 40; k++) begin
      dma_read(k % 8, 64'h0000_0005_0000_0000 + 64'(k) * 64'h1000, 16, 4'hF, 4'hF, {
               sec_bus_of(k % 8), 8'h00}, 8'(k), 1'b0);
    end
    wait_cycles(200);
    for (int k = 0; k < 60; k++) begin
      dma_write((k + 3) % 8, 64'h0000_0005_1000_0000 + 64'(k) * 64'h1000, 32, 4'hF, 4'hF, {
                sec_bus_of((k + 3) % 8), 8'h10}, 1'b0);
    end
    random_read(8'd1, 2, 7);
    wait_cycles(4000);
    writes = answered_writes();
    if (writes != 60) fail($sformatf("%0d of 60 writes answered while reads were stalled", writes));
    if (r_outstanding != 0) fail("cpu read not answered while inbound reads were stalled");
    mem_ar_rate = 100;
    drain();
  endtask

  // and every axi handshake stays closed until initialization ends
  logic init_done;

  assign init_done = scrub.init_done && dma_scrub.init_done;

  always @(posedge clk) begin
    if (!init_done && (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid ||
                       s_axi_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid ||
                       m_axi_bready || m_axi_rready))
      fail($sformatf("axi handshake open before initialization ended (rst_n %0b)", rst_n));
  end

  // every ready of the bridge stays low in reset and in the cycle it ends
  always @(posedge clk) begin
    if (!rst_n && (s_axi_awready || s_axi_wready || s_axi_arready || from_reasm.ready ||
                   m_axi_rready || m_axi_bready || tag.lookup_valid || tag.alloc_valid ||
                   s_axi_bvalid || s_axi_rvalid || m_axi_awvalid || m_axi_wvalid ||
                   m_axi_arvalid || to_voq.valid))
      fail("bridge handshake active in reset");
  end

  task automatic clear_bench();
    aw_q.delete();
    ar_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    foreach (exp_b[id]) exp_b[id].delete();
    foreach (exp_r[id]) exp_r[id].delete();
    exp_wr.delete();
    reasm_q.delete();
    ret_q.delete();
    maw_q.delete();
    mw_data_q.delete();
    mw_strb_q.delete();
    mw_last_q.delete();
    mb_q.delete();
    mar_q.delete();
    in_reads.delete();
    in_cpl.delete();
    exp_host.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      dma_exp[port].delete();
      dma_taken[port] = 0;
    end
    for (int id = 0; id < 32; id++) b_count[id] = 0;
    for (int cls = 0; cls < 3; cls++) begin
      used_hdr[cls]  = 0;
      used_data[cls] = 0;
    end
    b_outstanding = 0;
    r_outstanding = 0;
    in_reads_open = 0;
    wr_tlps_expected = 0;
    wr_tlps_seen = 0;
    reasm_busy = 1'b0;
  endtask

  task automatic test_reset();
    logic [127:0] data[$];
    logic [ 15:0] strb[$];
    reasm_rate = 70;
    for (int k = 0; k < 40; k++) begin
      random_write(8'($urandom_range(3)), $urandom_range(7), 1'b0, 31, 0);
      random_read(8'($urandom_range(3)), $urandom_range(7), 31);
      dma_write(k % 8, 64'h0000_0004_0000_0000 + 64'(k) * 64'h1000, 64, 4'hF, 4'hF, {
                sec_bus_of(k % 8), 8'h00}, 1'b0);
      dma_read(k % 8, 64'h0000_0004_0100_0000 + 64'(k) * 64'h1000, 256, 4'hF, 4'hF, {
               sec_bus_of(k % 8), 8'h00}, 8'(k), 1'b0);
    end
    wait_cycles(400 + $urandom_range(200));

    // reset in mid-traffic, then an access in the first cycle after it
    rst_n <= 1'b0;
    wait_cycles(1);
    clear_bench();
    expire_q.delete();
    wait_cycles(8);
    clear_bench();
    data = '{128'h0123_4567_89AB_CDEF_0011_2233_4455_6677};
    strb = '{16'hFFFF};
    cpu_rate = 100;
    cpu_write(8'd7, mem_addr(1, 32'h7000), 0, 4, 2'b01, data, strb, EXPECT_MEM, 2'b00, 1);
    cpu_read(8'd6, mem_addr(2, 32'h7000), 3, 4, 2'b01, READ_MEM, 2'b00);
    early = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    early = 1'b0;
    if (!s_axi_awvalid || !s_axi_arvalid) fail("first accesses not presented as reset ended");
    if (s_axi_awready || s_axi_arready) fail("address channel ready in the cycle reset ended");
    drain();
    // the bridge carries on with ordinary traffic
    for (int k = 0; k < 20; k++) begin
      random_write(8'($urandom_range(3)), $urandom_range(7), 1'b1, 15, 1);
      random_read(8'($urandom_range(3)), $urandom_range(7), 15);
      dma_read(k % 8, 64'h0000_0004_0200_0000 + 64'(k) * 64'h1000, 64, 4'hF, 4'hF, {
               sec_bus_of(k % 8), 8'h00}, 8'(k), 1'b0);
    end
    drain();
  endtask

  // Reads and configuration writes to a contained port that take their tags
  // only after its tags step are dropped in the bridge, and each gets exactly
  // one error response within 512 cycles of the step. The waiting request is
  // the later half of a fixed burst in the first round and a one-beat read in
  // the second.
  task automatic test_contain_late_tag();
    int tags_end;
    int sent;
    for (int round = 0; round < 2; round++) begin
      ep_drop = 1;
      sent = cpu_reads_seen;
      for (int k = 0; k < 60 + 4 * round; k++) begin
        cpu_read(8'(k % 4), mem_addr(3, 32'h1000 + 32'(64 * k)), 0, 4, 2'b01, READ_ERROR, 2'b10);
      end
      while (cpu_reads_seen < sent + 60 + 4 * round) @(posedge clk);
      if (round == 0) begin
        cpu_read(8'd5, mem_addr(3, 32'h80_1002), 7, 1, 2'b00, READ_ERROR, 2'b10);
        while (cpu_reads_seen < sent + 64) @(posedge clk);
      end else begin
        cpu_read(8'd6, mem_addr(3, 32'h2000), 0, 4, 2'b01, READ_ERROR, 2'b10);
      end
      single_write(8'd8, ecam_addr(sec_bus_of(3), 0, 0, 12'h10), 32'h55, 4'hF, EXPECT_NONE, 2'b10,
                   3);
      wait_cycles(100);
      if (cpu_reads_seen != sent + 64 || tag_busy != '1)
        fail($sformatf("%0d reads sent before the block", cpu_reads_seen - sent));

      blocked[3] = 1'b1;
      wait_cycles(80);
      contain_tags(3);
      tags_end = cycle;
      while ((r_outstanding != 0 || b_outstanding != 0) && cycle < tags_end + 512) @(posedge clk);
      if (r_outstanding != 0 || b_outstanding != 0) begin
        fail($sformatf(
             "%0d reads and %0d writes unanswered 512 cycles after the tags step",
             r_outstanding,
             b_outstanding
             ));
      end
      drain();
      if (cpu_reads_seen != sent + 64 || wr_tlps_seen != 0)
        fail("a request entered the host input while its port was blocked");
      blocked = '0;
      ep_drop = 0;
      dropped_q.delete();
    end
    if (drops_seen != 7) fail($sformatf("%0d requests dropped, 7 expected", drops_seen));
  endtask

  // a completer abort of a dma read is reported against the requester's port
  // with the header of the completion, and write errors are not
  task automatic test_in_error_port();
    mem_slverr_base = 64'h0000_0003_0000_5000;
    dma_read(2, 64'h0000_0003_0000_5000, 8, 4'hF, 4'hF, {sec_bus_of(2), 8'h00}, 8'd9, 1'b0);
    drain();
    for (int k = 0; k < 8; k++) begin
      automatic int port = (3 * k + 1) % NUM_ROOT_PORTS;
      dma_read(port, 64'h0000_0003_0000_5000 + 64'(256 * k), 4 + 4 * k, 4'hF, 4'hF, {
               sec_bus_of(port), 8'(k)}, 8'(20 + k), 1'b0);
      dma_read(port, 64'h0000_0003_0000_2000 + 64'(256 * k), 16, 4'hF, 4'hF, {
               sec_bus_of(port), 8'(k)}, 8'(40 + k), 1'b0);
    end
    dma_write(3, 64'h0000_0003_0000_5800, 8, 4'hF, 4'hF, {sec_bus_of(3), 8'h00}, 1'b0);
    drain();
    if (abort_sent.size() != 9)
      fail($sformatf("%0d completer abort completions, 9 expected", abort_sent.size()));
    if (abort_events.size() != abort_sent.size()) begin
      fail($sformatf(
           "%0d completer abort events for %0d completions", abort_events.size(), abort_sent.size()
           ));
    end
    for (int k = 0; k < abort_events.size() && k < abort_sent.size(); k++) begin
      if (abort_events[k].port != abort_sent[k].port)
        fail($sformatf(
             "completer abort %0d reported at port %0d, expected %0d",
             k,
             abort_events[k].port,
             abort_sent[k].port
             ));
      if (abort_events[k].hdr[95:0] != abort_sent[k].hdr[95:0])
        fail($sformatf(
             "completer abort %0d header %h, expected %h",
             k,
             abort_events[k].hdr[95:0],
             abort_sent[k].hdr[95:0]
             ));
    end
    if (err_count[ERR_COMPLETER_ABORT] != 1)
      fail($sformatf(
           "%0d write errors reported on the port 8 events", err_count[ERR_COMPLETER_ABORT]));
  endtask

  // no axi handshake opens while the bridge initializes after a reset in mid-traffic
  task automatic test_init_ready();
    int closed;
    for (int k = 0; k < 20; k++) begin
      random_write(8'($urandom_range(3)), $urandom_range(7), 1'b0, 15, 0);
      random_read(8'($urandom_range(3)), $urandom_range(7), 15);
      dma_write(k % 8, 64'h0000_0004_0000_0000 + 64'(k) * 64'h1000, 64, 4'hF, 4'hF, {
                sec_bus_of(k % 8), 8'h00}, 1'b0);
      dma_read(k % 8, 64'h0000_0004_0100_0000 + 64'(k) * 64'h1000, 64, 4'hF, 4'hF, {
               sec_bus_of(k % 8), 8'h00}, 8'(k), 1'b0);
    end
    wait_cycles(300);
    rst_n <= 1'b0;
    wait_cycles(1);
    clear_bench();
    expire_q.delete();
    wait_cycles(8);
    clear_bench();
    rst_n <= 1'b1;
    @(posedge clk);
    closed = 0;
    while (!init_done) begin
      @(posedge clk);
      closed++;
    end
    if (closed < 512) fail($sformatf("initialization ended %0d cycles after reset", closed));
    wait_cycles(2);
    if (!m_axi_bready || !m_axi_rready) fail("manager responses not taken after initialization");
    for (int k = 0; k < 8; k++) begin
      dma_write(k, 64'h0000_0004_0200_0000 + 64'(k) * 64'h1000, 16, 4'hF, 4'hF, {
                sec_bus_of(k), 8'h00}, 1'b0);
      dma_read(k, 64'h0000_0004_0300_0000 + 64'(k) * 64'h1000, 16, 4'hF, 4'hF, {sec_bus_of(k), 8'h00
               }, 8'(k), 1'b0);
    end
    drain();
  endtask

  initial begin
    errors = 0;
    serves = 0;
    for (int port = 0; port < NUM_ROOT_PORTS; port++) begin
      port_mps[port] = MPS_512;
      port_rcb128[port] = 1'b0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "wr_split";
    rst_n = 1'b0;
    wait_cycles(10);
    rst_n <= 1'b1;
    wait_cycles(5);
    unique case (test_name)
      "wr_split": test_wr_split();
      "b_timing": test_b_timing();
      "b_order": test_b_order();
      "rd_order": test_rd_order();
      "rd_buffer": test_rd_buffer();
      "rd_many": test_rd_many();
      "fixed_wrap": test_fixed_wrap();
      "decerr": test_decerr();
      "wr_blocked": test_wr_blocked();
      "cfg": test_cfg();
      "timeout": test_timeout();
      "in_write": test_in_write();
      "in_read": test_in_read();
      "in_read_whole": test_in_read_whole();
      "in_error": test_in_error();
      "in_reorder": test_in_reorder();
      "r_stall": test_r_stall();
      "msi": test_msi();
      "in_ar_lag": test_in_ar_lag();
      "in_ar_many": test_in_ar_many();
      "in_ar_stall": test_in_ar_stall();
      "rd_many_large": test_rd_many_large();
      "in_interleave": test_in_interleave();
      "in_stale_contain": test_in_stale_contain();
      "in_stale_reset": test_in_stale_reset();
      "in_stale_random": test_in_stale_random();
      "in_dma_pattern": test_in_dma_pattern();
      "in_error_one": test_in_error_one();
      "in_read_pass": test_in_read_pass();
      "in_stale_wrap": test_in_stale_wrap();
      "in_stale_held": test_in_stale_held();
      "reset": test_reset();
      "rd_ring": test_rd_ring();
      "rd_digest": test_rd_digest();
      "in_digest": test_in_digest();
      "contain_late_tag": test_contain_late_tag();
      "in_error_port": test_in_error_port();
      "init_ready": test_init_ready();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  `include "wk_host_bridge_chk_bind.svh"

endmodule
