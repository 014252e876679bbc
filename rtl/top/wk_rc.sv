module wk_rc
  import wk_pkg::*;
  import wk_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // root port link boundary
    input  logic      [NUM_ROOT_PORTS-1:0] link_up,
    input  wk_rate_e  [NUM_ROOT_PORTS-1:0] link_rate,
    input  wk_width_e [NUM_ROOT_PORTS-1:0] link_width,
    output logic      [NUM_ROOT_PORTS-1:0] link_disable,
    output logic      [NUM_ROOT_PORTS-1:0] link_retrain,

    input logic    [NUM_ROOT_PORTS-1:0]               rx_valid,
    input logic    [NUM_ROOT_PORTS-1:0][  BEAT_W-1:0] rx_data,
    input logic    [NUM_ROOT_PORTS-1:0]               rx_sop,
    input logic    [NUM_ROOT_PORTS-1:0]               rx_eop,
    input wk_pkt_e [NUM_ROOT_PORTS-1:0]               rx_type,
    input logic    [NUM_ROOT_PORTS-1:0][NBYTES_W-1:0] rx_nbytes,

    output logic    [NUM_ROOT_PORTS-1:0]               tx_valid,
    input  logic    [NUM_ROOT_PORTS-1:0]               tx_ready,
    output logic    [NUM_ROOT_PORTS-1:0][  BEAT_W-1:0] tx_data,
    output logic    [NUM_ROOT_PORTS-1:0]               tx_sop,
    output logic    [NUM_ROOT_PORTS-1:0]               tx_eop,
    output wk_pkt_e [NUM_ROOT_PORTS-1:0]               tx_type,
    output logic    [NUM_ROOT_PORTS-1:0][NBYTES_W-1:0] tx_nbytes,
    output logic    [NUM_ROOT_PORTS-1:0]               tx_nullify,

    // axi4 subordinate for cpu requests
    input  logic [AXI_SUB_ID_W-1:0] s_axi_awid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [             7:0] s_axi_awlen,
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [AXI_SUB_ID_W-1:0] s_axi_bid,
    output logic [             1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic [AXI_SUB_ID_W-1:0] s_axi_arid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [AXI_SUB_ID_W-1:0] s_axi_rid,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    // axi4 manager for inbound dma and msi
    output logic [AXI_MGR_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [AXI_MGR_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [AXI_MGR_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [AXI_MGR_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,

    // interrupts
    output logic [3:0] intx,
    output logic       irq
);


  localparam int NUM_RAMS = NUM_ROOT_PORTS + 5 * NUM_PORTS + 2 * NUM_PORTS + 2;
  localparam int RAM_VOQ = NUM_ROOT_PORTS;
  localparam int RAM_POOL = RAM_VOQ + 5 * NUM_PORTS;
  localparam int RAM_RDBUF = RAM_POOL + 2 * NUM_PORTS;
  localparam int RAM_DMABUF = RAM_RDBUF + 1;
  localparam int NUM_UPSET_SRC = 2 * NUM_ROOT_PORTS + 1;
  localparam int DISCARD_HOST = 3 * NUM_ROOT_PORTS + 2 * NUM_PORTS;
  localparam int NUM_DISCARD_SRC = DISCARD_HOST + 1;
  localparam int ERR_SRC = 5;

  // scrub table, one row per memory
  function automatic logic [NUM_RAMS-1:0][8:0] ram_last();
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (r < RAM_VOQ) ram_last[r] = 9'(REPLAY_WORDS - 1);
      else if (r < RAM_POOL) ram_last[r] = ((r - RAM_VOQ) % 5 == 2) ? 9'd127 : 9'(VOQ_CELLS - 1);
      else if (r < RAM_RDBUF) ram_last[r] = 9'(POOL_CELLS - 1);
      else if (r == RAM_RDBUF) ram_last[r] = 9'(RDBUF_WORDS - 1);
      else ram_last[r] = 9'(DMABUF_WORDS - 1);
    end
  endfunction

  function automatic logic [NUM_RAMS-1:0][3:0] ram_mem();
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (r < RAM_VOQ) ram_mem[r] = MEM_REPLAY;
      else if (r < RAM_POOL) ram_mem[r] = 4'(MEM_VOQ_BANK0 + (r - RAM_VOQ) % 5);
      else if (r < RAM_RDBUF) ram_mem[r] = 4'(MEM_POOL_BANK0 + (r - RAM_POOL) % 2);
      else if (r == RAM_RDBUF) ram_mem[r] = MEM_RDBUF;
      else ram_mem[r] = MEM_DMABUF;
    end
  endfunction

  function automatic logic [NUM_RAMS-1:0][3:0] ram_port();
    for (int r = 0; r < NUM_RAMS; r++) begin
      if (r < RAM_VOQ) ram_port[r] = 4'(r);
      else if (r < RAM_POOL) ram_port[r] = 4'((r - RAM_VOQ) / 5);
      else if (r < RAM_RDBUF) ram_port[r] = 4'((r - RAM_POOL) / 2);
      else ram_port[r] = 4'(HOST_PORT);
    end
  endfunction

  function automatic logic [NUM_UPSET_SRC-1:0][3:0] upset_port();
    for (int s = 0; s < NUM_UPSET_SRC; s++) begin
      upset_port[s] = (s < 2 * NUM_ROOT_PORTS) ? 4'(s % NUM_ROOT_PORTS) : 4'(HOST_PORT);
    end
  endfunction

  // switch
  wk_tlp_if voq_tlp[NUM_PORTS] ();
  wk_tlp_if reasm_tlp[NUM_PORTS] ();
  wk_credit_ret_if credit_ret[NUM_PORTS] ();
  wk_sched_if sched[NUM_PORTS] ();
  wk_credit_if credit[NUM_PORTS] ();
  wk_cell_if cell_in[NUM_PORTS] ();
  wk_cell_if cell_out[NUM_PORTS] ();
  wk_reasm_ledger_if ledger[NUM_PORTS] ();
  wk_xbar_cfg_if xbar_cfg ();

  // configuration and containment
  wk_port_cfg_if port_cfg[NUM_ROOT_PORTS] ();
  wk_blk_cfg_if blk ();
  wk_mmio_if mmio ();
  wk_tag_if tag ();
  wk_depart_if depart[NUM_PORTS] ();
  wk_tlp_if msi ();
  wk_contain_if contain ();
  wk_contain_if voq_contain[NUM_PORTS] ();
  wk_contain_if reasm_contain[NUM_PORTS] ();
  wk_contain_if port_contain[NUM_ROOT_PORTS] ();
  wk_contain_if host_contain ();
  wk_contain_if tracker_contain ();
  wk_contain_stat_if contain_stat ();
  wk_scrub_stat_if scrub_stat ();
  wk_blk_stat_if blk_stat ();

  // reports
  wk_err_if port_err[NUM_PORTS] ();
  wk_err_if unit_err[NUM_PORTS * ERR_SRC] ();
  wk_err_if scrub_err[NUM_PORTS] ();
  wk_err_if tracker_err[NUM_ROOT_PORTS] ();
  wk_err_if host_err ();
  logic [PORT_W-1:0] host_err_port;
  wk_err_if host_dma_err ();
  logic [PORT_W-1:0] host_dma_err_port;
  logic [NUM_ROOT_PORTS-1:0] host_abort;
  logic [2:0] host_stale;
  logic [NUM_ROOT_PORTS-1:0] host_unexpected;
  wk_err_if quota_err ();
  wk_upset_if upset[NUM_UPSET_SRC] ();
  wk_scrub_if scrub_ram[NUM_RAMS] ();
  wk_discard_if discard[NUM_DISCARD_SRC] ();
  wk_replay_drop_if replay_drop[NUM_ROOT_PORTS] ();

  logic [    NUM_ROOT_PORTS-1:0]                     dl_active;
  logic [    NUM_ROOT_PORTS-1:0]                     flushing;
  logic [    NUM_ROOT_PORTS-1:0]                     msg_dropped;
  logic [    NUM_ROOT_PORTS-1:0][               3:0] port_intx;
  logic [         NUM_PORTS-1:0][NUM_ROOT_PORTS-1:0] stall_event;
  logic [            PORT_W-1:0]                     grant_count;
  logic [       NUM_CLASSES-1:0]                     host_ready;
  logic [            PORT_W-1:0]                     match_count;
  logic [SCHED_WEIGHT_SUM_W-1:0]                     slot_weight;
  logic [         NUM_PORTS-1:0][   NUM_CLASSES-1:0] claim_valid;
  logic [         NUM_PORTS-1:0][   NUM_CLASSES-1:0] claim_valid_q;
  logic [     SCHED_CLAIM_W-1:0]                     claims;
  logic [          NUM_RAMS-1:0]                     ram_ready;
  logic                                              ready_q;
  logic [    NUM_ROOT_PORTS-1:0]                     port_link_up;
  logic                                              time_tick;
  logic [    NUM_ROOT_PORTS-1:0]                     aged_valid;
  logic [    NUM_ROOT_PORTS-1:0][              15:0] aged_requester;
  logic [    NUM_ROOT_PORTS-1:0][               7:0] aged_tag;
  logic [    NUM_ROOT_PORTS-1:0]                     answered;

  // verilator lint_off UNUSEDSIGNAL
  // host completions have no peer table, so input 8's reports go nowhere
  logic [         NUM_PORTS-1:0]                     cpl_drop;
  logic [         NUM_PORTS-1:0]                     cpl_keep;
  logic [         NUM_PORTS-1:0][        BEAT_W-1:0] cpl_hdr;
  logic [         NUM_PORTS-1:0][        PORT_W-1:0] cpl_dest;
  logic [         NUM_PORTS-1:0]                     flushed_valid;
  logic [         NUM_PORTS-1:0][        PORT_W-1:0] flushed_port;
  // verilator lint_on UNUSEDSIGNAL

  // The block takes no traffic until every memory has been written once, so a
  // link counts as down and the cpu port stalls until then.
  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram_ready
    assign ram_ready[r] = scrub_ram[r].init_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= &ram_ready;
  end

  assign port_link_up = link_up & {NUM_ROOT_PORTS{ready_q}};

  // containment views, each unit answers on its own copy
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_views
    wk_contain_view u_voq_view (
        .master(contain),
        .view  (voq_contain[i])
    );

    wk_contain_view u_reasm_view (
        .master(contain),
        .view  (reasm_contain[i])
    );

    assign contain.flush_done[i] = voq_contain[i].flush_done[i];
    assign contain.reasm_done[i] = reasm_contain[i].reasm_done[i];
  end

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port_views
    wk_contain_view u_port_view (
        .master(contain),
        .view  (port_contain[p])
    );

    assign contain.answer_done[p] = port_contain[p].answer_done[p];
  end

  wk_contain_view u_host_view (
      .master(contain),
      .view  (host_contain)
  );

  wk_contain_view u_tracker_view (
      .master(contain),
      .view  (tracker_contain)
  );

  assign contain.tags_done = tracker_contain.tags_done;
  assign contain.discard_pulse = host_contain.discard_pulse;

  // root ports
  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    wk_root_port #(
        .PORT(p)
    ) u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .link_up        (port_link_up[p]),
        .link_rate      (link_rate[p]),
        .link_width     (link_width[p]),
        .link_disable   (link_disable[p]),
        .link_retrain   (link_retrain[p]),
        .rx_valid       (rx_valid[p]),
        .rx_data        (rx_data[p]),
        .rx_sop         (rx_sop[p]),
        .rx_eop         (rx_eop[p]),
        .rx_type        (rx_type[p]),
        .rx_nbytes      (rx_nbytes[p]),
        .tx_valid       (tx_valid[p]),
        .tx_ready       (tx_ready[p]),
        .tx_data        (tx_data[p]),
        .tx_sop         (tx_sop[p]),
        .tx_eop         (tx_eop[p]),
        .tx_type        (tx_type[p]),
        .tx_nbytes      (tx_nbytes[p]),
        .tx_nullify     (tx_nullify[p]),
        .voq_tlp        (voq_tlp[p]),
        .reasm_tlp      (reasm_tlp[p]),
        .credit_ret     (credit_ret[p]),
        .credit         (credit[p]),
        .peer_credit    (credit[p]),
        .ledger         (ledger[p]),
        .cfg            (port_cfg[p]),
        .route          (port_cfg),
        .contain        (port_contain[p]),
        .err            (unit_err[p*ERR_SRC]),
        .upset          (upset[p]),
        .scrub          (scrub_ram[p]),
        .dll_discard    (discard[p]),
        .replay_drop    (replay_drop[p]),
        .egress_discard (discard[2*NUM_ROOT_PORTS+2*NUM_PORTS+p]),
        .to_output      (cell_out[p]),
        .from_input     (cell_in[p]),
        .xbar_cfg       (xbar_cfg),
        .cpl_drop       (cpl_drop[p]),
        .cpl_keep       (cpl_keep[p]),
        .cpl_hdr        (cpl_hdr[p]),
        .cpl_dest       (cpl_dest[p]),
        .flushed_valid  (flushed_valid[p]),
        .flushed_port   (flushed_port[p]),
        .time_tick      (time_tick),
        .peer_age_limit (blk.peer_age_limit),
        .aged_valid     (aged_valid[p]),
        .aged_requester (aged_requester[p]),
        .aged_tag       (aged_tag[p]),
        .answered       (answered[p]),
        .flushing       (flushing[p]),
        .dl_active      (dl_active[p]),
        .requester_reset(flushing),
        .intx           (port_intx[p]),
        .msg_dropped    (msg_dropped[p])
    );

    // The ingress is closed while the table answers, so a dropped message and
    // an answer never meet on this source.
    assign discard[NUM_ROOT_PORTS+p].valid = msg_dropped[p] || answered[p];
    assign discard[NUM_ROOT_PORTS+p].port = PORT_W'(p);
    assign discard[NUM_ROOT_PORTS+p].kind = msg_dropped[p] ? DISCARD_MSG_DROPPED : DISCARD_NONPOSTED;

    // An unexpected completion is logged with the header that the host bridge
    // reports, against the root port it came from, so the tracker's copy is dropped.
    // A completer abort of a dma read goes to the requester's port, and its
    // header wins because its class is the lower.
    assign host_unexpected[p] = host_err.event_pulse[ERR_UNEXPECTED_CPL] &&
        host_err_port == PORT_W'(p);
    assign host_abort[p] = host_dma_err.event_pulse[ERR_COMPLETER_ABORT] &&
        host_dma_err_port == PORT_W'(p);
    assign unit_err[p*ERR_SRC+3].event_pulse = (tracker_err[p].event_pulse &
        ~(NUM_ERR'(1) << ERR_UNEXPECTED_CPL)) | (NUM_ERR'(host_unexpected[p]) << ERR_UNEXPECTED_CPL) |
        (NUM_ERR'(host_abort[p]) << ERR_COMPLETER_ABORT);
    assign unit_err[p*ERR_SRC+3].hdr_valid = tracker_err[p].hdr_valid || host_unexpected[p] ||
        host_abort[p];
    assign unit_err[p*ERR_SRC+3].hdr = host_abort[p] ? host_dma_err.hdr :
        host_unexpected[p] ? host_err.hdr : tracker_err[p].hdr;

    assign credit[p].blocked = contain.blocked[p];
    assign credit[p].held = contain.held[p];
  end

  // output 8 has no peer table, so host and peer requests see its quota alike
  assign credit[HOST_PORT].blocked = contain.blocked[HOST_PORT];
  assign credit[HOST_PORT].held = contain.held[HOST_PORT];
  assign credit[HOST_PORT].peer_np = credit[HOST_PORT].avail[CLS_NP];

  // inputs
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    wk_voq #(
        .INPUT(i)
    ) u_voq (
        .clk          (clk),
        .rst_n        (rst_n),
        .tlp_in       (voq_tlp[i]),
        .sched        (sched[i]),
        .credit       (credit),
        .cell_out     (cell_in[i]),
        .depart       (depart[i]),
        .credit_ret   (credit_ret[i]),
        .contain      (voq_contain[i]),
        .discard      (discard[2*NUM_ROOT_PORTS+i]),
        .scrub        (scrub_ram[RAM_VOQ+5*i+:5]),
        .err          (unit_err[i*ERR_SRC+1]),
        .blk          (blk),
        .route        (port_cfg),
        .stall_event  (stall_event[i]),
        .cpl_drop     (cpl_drop[i]),
        .cpl_keep     (cpl_keep[i]),
        .cpl_hdr      (cpl_hdr[i]),
        .cpl_dest     (cpl_dest[i]),
        .flushed_valid(flushed_valid[i]),
        .flushed_port (flushed_port[i])
    );
  end

  // only input 8 carries host requests, so only it asks the tracker
  for (genvar i = 0; i < NUM_ROOT_PORTS; i++) begin : g_no_depart
    assign depart[i].live = 1'b1;
  end

  wk_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .voq        (sched),
      .credit     (credit),
      .xbar       (xbar_cfg),
      .grant_count(grant_count),
      .match_count(match_count),
      .slot_weight(slot_weight)
  );

  wk_xbar u_xbar (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (xbar_cfg),
      .in   (cell_in),
      .out  (cell_out)
  );

  // outputs
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    wk_reasm #(
        .OUTPUT(j)
    ) u_reasm (
        .clk       (clk),
        .rst_n     (rst_n),
        .cell_in   (cell_out[j]),
        .xcfg      (xbar_cfg),
        .credit    (credit[j]),
        .tlp_out   (reasm_tlp[j]),
        .host_ready(host_ready),
        .ledger    (ledger[j]),
        .contain   (reasm_contain[j]),
        .discard   (discard[2*NUM_ROOT_PORTS+NUM_PORTS+j]),
        .scrub     (scrub_ram[RAM_POOL+2*j+:2]),
        .err       (unit_err[j*ERR_SRC+2])
    );
  end

  wk_reasm_quota u_quota (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(credit[HOST_PORT]),
      .ledger(ledger[HOST_PORT]),
      .err   (quota_err)
  );

  // host port
  wk_host_bridge u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (ready_q),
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
      .to_voq       (voq_tlp[HOST_PORT]),
      .voq_ret      (credit_ret[HOST_PORT]),
      .from_reasm   (reasm_tlp[HOST_PORT]),
      .host_ready   (host_ready),
      .msi          (msi),
      .tag          (tag),
      .mmio         (mmio),
      .route        (port_cfg),
      .contain      (host_contain),
      .discard      (discard[DISCARD_HOST]),
      .scrub        (scrub_ram[RAM_RDBUF]),
      .dma_scrub    (scrub_ram[RAM_DMABUF]),
      .err          (host_err),
      .err_port     (host_err_port),
      .dma_err      (host_dma_err),
      .dma_err_port (host_dma_err_port),
      .stale_count  (host_stale)
  );

  wk_cpl_tracker u_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .tag      (tag),
      .depart   (depart[HOST_PORT]),
      .blk      (blk),
      .contain  (tracker_contain),
      .err      (tracker_err),
      .upset    (upset[2*NUM_ROOT_PORTS]),
      .time_tick(time_tick)
  );

  assign unit_err[HOST_PORT*ERR_SRC].event_pulse = (host_err.event_pulse &
      ~(NUM_ERR'(|host_unexpected) << ERR_UNEXPECTED_CPL)) | quota_err.event_pulse;
  assign unit_err[HOST_PORT*ERR_SRC].hdr_valid = host_err.hdr_valid && !(|host_unexpected);
  assign unit_err[HOST_PORT*ERR_SRC].hdr = host_err.hdr;
  assign unit_err[HOST_PORT*ERR_SRC+3].event_pulse = '0;
  assign unit_err[HOST_PORT*ERR_SRC+3].hdr_valid = 1'b0;
  assign unit_err[HOST_PORT*ERR_SRC+3].hdr = '0;

  // one error report per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_err
    wk_err_merge #(
        .NUM_SRC(ERR_SRC)
    ) u_merge (
        .src(unit_err[p*ERR_SRC+:ERR_SRC]),
        .dst(port_err[p])
    );
  end

  // containment, configuration and scrubbing
  wk_contain #(
      .NUM_DISCARD_SRC(NUM_DISCARD_SRC)
  ) u_contain (
      .clk        (clk),
      .rst_n      (rst_n),
      .err        (port_err),
      .discard    (discard),
      .replay_drop(replay_drop),
      .contain    (contain),
      .stat       (contain_stat),
      .upset      (upset[NUM_ROOT_PORTS+:NUM_ROOT_PORTS]),
      .link_up    (port_link_up),
      .dl_active  (dl_active),
      .stall_event(stall_event),
      .flushing   (flushing)
  );

  wk_cfg u_cfg (
      .clk    (clk),
      .rst_n  (rst_n),
      .mmio   (mmio),
      .port   (port_cfg),
      .blk    (blk),
      .contain(contain_stat),
      .scrub  (scrub_stat),
      .stat   (blk_stat),
      .msi    (msi),
      .irq    (irq)
  );

  wk_scrub #(
      .NUM_RAMS     (NUM_RAMS),
      .NUM_UPSET_SRC(NUM_UPSET_SRC),
      .RAM_LAST     (ram_last()),
      .RAM_MEM      (ram_mem()),
      .RAM_PORT     (ram_port()),
      .UPSET_PORT   (upset_port())
  ) u_scrub (
      .clk  (clk),
      .rst_n(rst_n),
      .blk  (blk),
      .ram  (scrub_ram),
      .upset(upset),
      .stat (scrub_stat),
      .err  (scrub_err)
  );

  // memory errors that the scrubber raises at their owning port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_scrub_err
    assign unit_err[p*ERR_SRC+4].event_pulse = scrub_err[p].event_pulse;
    assign unit_err[p*ERR_SRC+4].hdr_valid = scrub_err[p].hdr_valid;
    assign unit_err[p*ERR_SRC+4].hdr = scrub_err[p].hdr;
  end

  // block counters
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_claim
    assign claim_valid[j] = credit[j].claim_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) claim_valid_q <= '0;
    else claim_valid_q <= claim_valid;
  end

  always_comb begin
    claims = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        claims += SCHED_CLAIM_W'(claim_valid[j][c] && !claim_valid_q[j][c]);
      end
    end
  end

  // Host requests dropped in the bridge because their tag ended, and killed
  // requests dropped at the root port outputs. Tlps of the host port lost to
  // a double-bit error are counted apart: those of input 8 dropped at any
  // output, those of output 8's pool, and those lost when input 8
  // reinitializes. A double-bit error in one of the bridge's buffers loses no
  // tlp, because its data leaves poisoned or as SLVERR, so it is not counted
  // here.
  logic [HOST_DISCARD_W-1:0] host_discards;
  logic [HOST_DISCARD_W-1:0] host_uncorr;
  logic [NUM_ROOT_PORTS-1:0] killed;
  logic [     NUM_PORTS-1:0] host_lost;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_host_lost
    localparam int S = 2 * NUM_ROOT_PORTS + NUM_PORTS + j;

    if (j < NUM_ROOT_PORTS) begin : g_killed
      assign killed[j] = discard[S].valid && discard[S].port == PORT_W'(HOST_PORT) &&
          discard[S].kind != DISCARD_UNCORR;
    end

    assign host_lost[j] = discard[S].valid && discard[S].port == PORT_W'(HOST_PORT) &&
        discard[S].kind == DISCARD_UNCORR;
  end

  always_comb begin
    host_discards = HOST_DISCARD_W'(host_contain.discard_pulse[HOST_PORT]);
    for (int j = 0; j < NUM_ROOT_PORTS; j++) host_discards += HOST_DISCARD_W'(killed[j]);

    host_uncorr = HOST_DISCARD_W'(discard[2*NUM_ROOT_PORTS+HOST_PORT].valid &&
                        discard[2*NUM_ROOT_PORTS+HOST_PORT].port == PORT_W'(HOST_PORT) &&
                        discard[2*NUM_ROOT_PORTS+HOST_PORT].kind == DISCARD_UNCORR);
    for (int j = 0; j < NUM_PORTS; j++) host_uncorr += HOST_DISCARD_W'(host_lost[j]);
  end

  assign blk_stat.timeslot = sched[0].phase == PHASE_W'(CELL_BEATS - 1);
  assign blk_stat.grants = SCHED_GRANT_W'(grant_count);
  assign blk_stat.weight_sum = slot_weight;
  assign blk_stat.revoked = SCHED_GRANT_W'(match_count - grant_count);
  assign blk_stat.claims = claims;
  assign blk_stat.host_discard = host_discards;
  assign blk_stat.host_timeout = tag.end_valid && tag.end_ready && tag.end_timeout;
  assign blk_stat.host_write_error = m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00;
  assign blk_stat.host_stale = host_stale;
  assign blk_stat.host_uncorr = host_uncorr;

  // aged peer requests, the lowest port of the cycle for the log
  always_comb begin
    blk_stat.peer_aged = '0;
    blk_stat.peer_aged_port = '0;
    blk_stat.peer_aged_requester = '0;
    blk_stat.peer_aged_tag = '0;
    for (int p = NUM_ROOT_PORTS - 1; p >= 0; p--) begin
      blk_stat.peer_aged += PEER_AGED_W'(aged_valid[p]);
      if (aged_valid[p]) begin
        blk_stat.peer_aged_port = 3'(p);
        blk_stat.peer_aged_requester = aged_requester[p];
        blk_stat.peer_aged_tag = aged_tag[p];
      end
    end
  end

  // interrupts
  always_comb begin
    intx = '0;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) intx = intx | port_intx[p];
  end

endmodule
