module wk_host_bridge
  import wk_pkg::*;
  import wk_host_pkg::*;
  import wk_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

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
    // bursts of one id are counted in beats, so rlast is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,

    // host input 8 and output 8
           wk_tlp_if.src                              to_voq,
           wk_credit_ret_if.ingress                   voq_ret,
           wk_tlp_if.dst                              from_reasm,
    output logic                    [NUM_CLASSES-1:0] host_ready,
           wk_tlp_if.dst                              msi,

    wk_tag_if.bridge tag,
    wk_mmio_if.host mmio,
    wk_port_cfg_if.route route[NUM_ROOT_PORTS],
    wk_contain_if.unit contain,
    wk_discard_if.src discard,
    wk_scrub_if.ram scrub,
    wk_scrub_if.ram dma_scrub,
    wk_err_if.src err,

    // root port of an unexpected completion reported on err
    output logic [PORT_W-1:0] err_port,

    // errors of dma reads, against the requester's root port on dma_err_port
    wk_err_if.src dma_err,
    output logic [PORT_W-1:0] dma_err_port,

    // stale manager responses and reads consumed in this cycle
    output logic [2:0] stale_count
);

  // root port windows and bus ranges
  logic    [NUM_ROOT_PORTS-1:0][31:20] mem_base;
  logic    [NUM_ROOT_PORTS-1:0][31:20] mem_limit;
  logic    [NUM_ROOT_PORTS-1:0][63:20] pref_base;
  logic    [NUM_ROOT_PORTS-1:0][63:20] pref_limit;
  logic    [NUM_ROOT_PORTS-1:0][  7:0] sec_bus;
  logic    [NUM_ROOT_PORTS-1:0][  7:0] sub_bus;
  logic    [NUM_ROOT_PORTS-1:0]        mem_enable;
  logic    [NUM_ROOT_PORTS-1:0]        ido_req_en;
  logic    [NUM_ROOT_PORTS-1:0]        ido_cpl_en;
  wk_mps_e [NUM_ROOT_PORTS-1:0]        mps;
  logic    [NUM_ROOT_PORTS-1:0]        rcb_128;

  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_route
    assign mem_base[port]   = route[port].mem_base;
    assign mem_limit[port]  = route[port].mem_limit;
    assign pref_base[port]  = route[port].pref_base;
    assign pref_limit[port] = route[port].pref_limit;
    assign sec_bus[port]    = route[port].sec_bus;
    assign sub_bus[port]    = route[port].sub_bus;
    assign mem_enable[port] = route[port].mem_enable;
    assign ido_req_en[port] = route[port].ido_req_en;
    assign ido_cpl_en[port] = route[port].ido_cpl_en;
    assign mps[port]        = route[port].mps;
    assign rcb_128[port]    = route[port].rcb_128;
  end

  // address decode of both subordinate channels
  logic         [AXI_ADDR_W-1:0] wr_dec_addr;
  logic         [AXI_ADDR_W-1:0] rd_dec_addr;
  wk_host_dec_t                  wr_dec;
  wk_host_dec_t                  rd_dec;

  wk_host_decode u_wr_decode (
      .addr      (wr_dec_addr),
      .mem_base  (mem_base),
      .mem_limit (mem_limit),
      .pref_base (pref_base),
      .pref_limit(pref_limit),
      .sec_bus   (sec_bus),
      .sub_bus   (sub_bus),
      .mem_enable(mem_enable),
      .blocked   (contain.blocked[NUM_ROOT_PORTS-1:0]),
      .ido_req_en(ido_req_en),
      .dec       (wr_dec)
  );

  wk_host_decode u_rd_decode (
      .addr      (rd_dec_addr),
      .mem_base  (mem_base),
      .mem_limit (mem_limit),
      .pref_base (pref_base),
      .pref_limit(pref_limit),
      .sec_bus   (sec_bus),
      .sub_bus   (sub_bus),
      .mem_enable(mem_enable),
      .blocked   (contain.blocked[NUM_ROOT_PORTS-1:0]),
      .ido_req_en(ido_req_en),
      .dec       (rd_dec)
  );

  // cpu writes
  logic                        wr_req_valid;
  logic                        wr_req_ready;
  wk_host_req_t                wr_req;
  logic                        wr_entered;
  logic                        mmio_wr_valid;
  logic                        mmio_wr_ready;
  logic                        mmio_wr_ecam;
  logic         [        27:0] mmio_wr_addr;
  logic         [        31:0] mmio_wr_data;
  logic         [         3:0] mmio_wr_be;
  logic                        mmio_wr_done;
  logic                        mmio_wr_error;
  logic                        cfg_done;
  logic         [BENTRY_W-1:0] cfg_entry;
  logic                        cfg_error;
  logic                        wr_discard;
  logic         [  PORT_W-1:0] wr_discard_port;

  wk_host_sub_wr u_sub_wr (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .enable       (enable),
      .dec_addr     (wr_dec_addr),
      .dec          (wr_dec),
      .req_valid    (wr_req_valid),
      .req_ready    (wr_req_ready),
      .req          (wr_req),
      .entered      (wr_entered),
      .mmio_valid   (mmio_wr_valid),
      .mmio_ready   (mmio_wr_ready),
      .mmio_ecam    (mmio_wr_ecam),
      .mmio_addr    (mmio_wr_addr),
      .mmio_data    (mmio_wr_data),
      .mmio_be      (mmio_wr_be),
      .mmio_done    (mmio_wr_done),
      .mmio_error   (mmio_wr_error),
      .cfg_done     (cfg_done),
      .cfg_entry    (cfg_entry),
      .cfg_error    (cfg_error),
      .discard      (wr_discard),
      .discard_port (wr_discard_port)
  );

  // cpu reads
  logic                             rdbuf_ready;
  logic                             alloc_valid;
  logic                             alloc_ready;
  logic          [      SLOT_W-1:0] alloc_slot;
  wk_host_slot_t                    alloc_info;
  logic          [     WORDS_W-1:0] alloc_words;
  logic                             alloc_force_buffer;
  logic          [AXI_SUB_ID_W-1:0] probe_id;
  logic                             probe_busy;
  logic          [  RDBUF_ADDR_W:0] free_words;
  logic                             rd_req_valid;
  logic                             rd_req_ready;
  wk_host_req_t                     rd_req;
  logic                             mmio_rd_valid;
  logic                             mmio_rd_ready;
  logic                             mmio_rd_ecam;
  logic          [            27:0] mmio_rd_addr;
  logic          [             3:0] mmio_rd_be;
  logic          [      SLOT_W-1:0] mmio_rd_slot;

  wk_host_sub_rd u_sub_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .enable            (rdbuf_ready && enable),
      .dec_addr          (rd_dec_addr),
      .dec               (rd_dec),
      .alloc_valid       (alloc_valid),
      .alloc_ready       (alloc_ready),
      .alloc_slot        (alloc_slot),
      .alloc_info        (alloc_info),
      .alloc_words       (alloc_words),
      .alloc_force_buffer(alloc_force_buffer),
      .probe_id          (probe_id),
      .probe_busy        (probe_busy),
      .free_words        (free_words),
      .req_valid         (rd_req_valid),
      .req_ready         (rd_req_ready),
      .req               (rd_req),
      .mmio_valid        (mmio_rd_valid),
      .mmio_ready        (mmio_rd_ready),
      .mmio_ecam         (mmio_rd_ecam),
      .mmio_addr         (mmio_rd_addr),
      .mmio_be           (mmio_rd_be),
      .mmio_slot         (mmio_rd_slot)
  );

  // read slots
  logic                       done_valid;
  logic          [SLOT_W-1:0] done_slot;
  logic                       done_error;
  logic          [       1:0] done_resp;
  logic                       beat_valid;
  logic          [SLOT_W-1:0] beat_slot;
  logic                       beat_last;
  logic                       play_valid;
  logic                       play_ready;
  logic          [SLOT_W-1:0] play_slot;
  logic          [SLOT_W-1:0] cpl_slot;
  wk_host_slot_t              cpl_info;
  logic          [SLOT_W-1:0] play_info_slot;
  wk_host_slot_t              play_info;

  wk_host_rdctl u_rdctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_ready       (alloc_ready),
      .alloc_slot        (alloc_slot),
      .alloc_info        (alloc_info),
      .alloc_words       (alloc_words),
      .alloc_force_buffer(alloc_force_buffer),
      .probe_id          (probe_id),
      .probe_busy        (probe_busy),
      .free_words        (free_words),
      .done_valid        (done_valid),
      .done_slot         (done_slot),
      .done_error        (done_error),
      .done_resp         (done_resp),
      .beat_valid        (beat_valid),
      .beat_slot         (beat_slot),
      .beat_last         (beat_last),
      .play_valid        (play_valid),
      .play_ready        (play_ready),
      .play_slot         (play_slot),
      .a_slot            (cpl_slot),
      .a_info            (cpl_info),
      .b_slot            (play_info_slot),
      .b_info            (play_info)
  );

  // local accesses
  logic              mmio_rsp_valid;
  logic              mmio_rsp_ready;
  logic [SLOT_W-1:0] mmio_rsp_slot;
  logic [      31:0] mmio_rsp_data;
  logic              mmio_rsp_error;

  wk_host_mmio u_mmio (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (mmio_wr_valid),
      .wr_ready (mmio_wr_ready),
      .wr_ecam  (mmio_wr_ecam),
      .wr_addr  (mmio_wr_addr),
      .wr_data  (mmio_wr_data),
      .wr_be    (mmio_wr_be),
      .wr_done  (mmio_wr_done),
      .wr_error (mmio_wr_error),
      .rd_valid (mmio_rd_valid),
      .rd_ready (mmio_rd_ready),
      .rd_ecam  (mmio_rd_ecam),
      .rd_addr  (mmio_rd_addr),
      .rd_be    (mmio_rd_be),
      .rd_slot  (mmio_rd_slot),
      .rsp_valid(mmio_rsp_valid),
      .rsp_ready(mmio_rsp_ready),
      .rsp_slot (mmio_rsp_slot),
      .rsp_data (mmio_rsp_data),
      .rsp_error(mmio_rsp_error),
      .mmio     (mmio)
  );

  // output 8
  logic                                                              host_cpl_valid;
  logic                                                              host_cpl_ready;
  logic         [     BEAT_W-1:0]                                    host_cpl_data;
  logic                                                              host_cpl_sop;
  logic                                                              host_cpl_eop;
  logic         [     PORT_W-1:0]                                    host_cpl_src;
  logic                                                              host_cpl_ido;
  logic         [            1:0]                                    host_cpl_hash;
  logic         [ORDER_SEQ_W-1:0]                                    host_cpl_snap;
  logic         [  NUM_PORTS-1:0][ ORDER_SEQ_W-1:0]                  b_seq;
  logic         [  NUM_PORTS-1:0][ORDER_HASHES-1:0][ORDER_SEQ_W-1:0] b_seq_hash;
  logic                                                              np_room;
  logic                                                              cpl_room;
  logic                                                              plan_valid;
  logic                                                              plan_ready;
  wk_dma_plan_t                                                      plan;
  logic                                                              err_write_slverr;
  logic                                                              err_write_decerr;
  logic                                                              stale_read;
  logic                                                              stale_b;
  logic         [  NUM_PORTS-1:0]                                    blocked_q;
  logic         [  NUM_PORTS-1:0]                                    epoch_event_q;

  // Every manager read and write of an input outstanding when the input
  // closes is stale from then on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_q     <= '0;
      epoch_event_q <= '0;
    end else begin
      blocked_q     <= contain.blocked;
      epoch_event_q <= contain.blocked & ~blocked_q;
    end
  end

  wk_host_mgr u_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .in_valid        (from_reasm.valid),
      .in_ready        (from_reasm.ready),
      .in_data         (from_reasm.data),
      .in_sop          (from_reasm.sop),
      .in_eop          (from_reasm.eop),
      .in_meta         (from_reasm.meta),
      .np_room         (np_room),
      .blocked         (blocked_q),
      .epoch_event     (epoch_event_q),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .cpl_valid       (host_cpl_valid),
      .cpl_ready       (host_cpl_ready),
      .cpl_data        (host_cpl_data),
      .cpl_sop         (host_cpl_sop),
      .cpl_eop         (host_cpl_eop),
      .cpl_src         (host_cpl_src),
      .cpl_ido         (host_cpl_ido),
      .cpl_hash        (host_cpl_hash),
      .cpl_snap        (host_cpl_snap),
      .b_seq           (b_seq),
      .b_seq_hash      (b_seq_hash),
      .plan_valid      (plan_valid),
      .plan_ready      (plan_ready),
      .plan            (plan),
      .err_write_slverr(err_write_slverr),
      .err_write_decerr(err_write_decerr),
      .stale_read      (stale_read),
      .stale_b         (stale_b)
  );

  // inbound read data and completions
  logic                             dma_wr_valid;
  logic         [DMABUF_ADDR_W-1:0] dma_wr_addr;
  logic         [DMABUF_DATA_W-1:0] dma_wr_data;
  logic                             dma_buf_ready;
  logic                             job_valid;
  logic                             job_ready;
  logic                             job_has_desc;
  wk_dma_desc_t                     job_desc;
  wk_dma_job_t                      job;
  logic                             read_done_valid;
  logic         [   DMA_SLOT_W-1:0] read_done_slot;
  logic                             stale_beat;
  logic                             stray_beat;
  logic                             gen_valid;
  logic                             gen_ready;
  logic         [       BEAT_W-1:0] gen_data;
  logic                             gen_sop;
  logic                             gen_eop;
  logic         [     NBYTES_W-1:0] gen_nbytes;
  wk_tlp_meta_t                     gen_meta;
  logic                             err_abort;
  logic                             err_unsupported;
  logic         [       BEAT_W-1:0] gen_err_hdr;
  logic         [       PORT_W-1:0] gen_err_port;
  logic                             dma_sbe;
  logic                             dma_dbe;
  logic                             stale_cpl;
  logic                             gen_closed;
  logic                             stale_out;
  logic                             ended_out;

  wk_host_dmard u_dmard (
      .clk            (clk),
      .rst_n          (rst_n),
      .plan_valid     (plan_valid),
      .plan_ready     (plan_ready),
      .plan           (plan),
      .mps            (mps),
      .rcb_128        (rcb_128),
      .ido_cpl_en     (ido_cpl_en),
      .blocked        (blocked_q),
      .epoch_event    (epoch_event_q),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .buf_ready      (dma_buf_ready && enable),
      .wr_valid       (dma_wr_valid),
      .wr_addr        (dma_wr_addr),
      .wr_data        (dma_wr_data),
      .cpl_valid      (job_valid),
      .cpl_ready      (job_ready),
      .cpl_has_desc   (job_has_desc),
      .cpl_desc       (job_desc),
      .cpl_job        (job),
      .read_done_valid(read_done_valid),
      .read_done_slot (read_done_slot),
      .stale_beat     (stale_beat),
      .stray_beat     (stray_beat)
  );

  wk_host_cplgen u_cplgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (job_valid),
      .in_ready       (job_ready),
      .in_has_desc    (job_has_desc),
      .in_desc        (job_desc),
      .in_job         (job),
      .read_done_valid(read_done_valid),
      .read_done_slot (read_done_slot),
      .wr_valid       (dma_wr_valid),
      .wr_addr        (dma_wr_addr),
      .wr_data        (dma_wr_data),
      .buf_ready      (dma_buf_ready),
      .scrub          (dma_scrub),
      .epoch_event    (epoch_event_q),
      .blocked        (blocked_q),
      .out_valid      (gen_valid),
      .out_ready      (gen_ready),
      .out_data       (gen_data),
      .out_sop        (gen_sop),
      .out_eop        (gen_eop),
      .out_nbytes     (gen_nbytes),
      .out_meta       (gen_meta),
      .out_closed     (gen_closed),
      .err_abort      (err_abort),
      .err_unsupported(err_unsupported),
      .err_hdr        (gen_err_hdr),
      .err_port       (gen_err_port),
      .err_sbe        (dma_sbe),
      .err_dbe        (dma_dbe),
      .stale_cpl      (stale_cpl)
  );

  // stale responses, r beats of no read, reads dropped before ar and completions dropped
  always_ff @(posedge clk) begin
    if (!rst_n) stale_count <= '0;
    else begin
      stale_count <= 3'(stale_beat || stray_beat) + 3'(stale_b) + 3'(stale_read) + 3'(stale_cpl) +
          3'(stale_out);
    end
  end

  // completions of cpu requests
  logic                    st_valid;
  logic                    st_ready;
  logic [  AXI_DATA_W-1:0] st_data;
  logic [AXI_SUB_ID_W-1:0] st_id;
  logic                    st_rlast;
  logic [      SLOT_W-1:0] st_slot;
  logic                    st_slot_last;
  logic                    buf_wr_valid;
  logic                    buf_wr_ready;
  logic [RDBUF_ADDR_W-1:0] buf_wr_addr;
  logic [RDBUF_DATA_W-1:0] buf_wr_data;
  logic                    err_unexpected;
  logic                    err_poisoned;
  logic [      BEAT_W-1:0] cpl_err_hdr;
  logic [      PORT_W-1:0] cpl_err_port;

  wk_host_cpl u_cpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .cpl_valid          (host_cpl_valid),
      .cpl_ready          (host_cpl_ready),
      .cpl_data           (host_cpl_data),
      .cpl_sop            (host_cpl_sop),
      .cpl_eop            (host_cpl_eop),
      .cpl_src            (host_cpl_src),
      .cpl_ido            (host_cpl_ido),
      .cpl_hash           (host_cpl_hash),
      .cpl_snap           (host_cpl_snap),
      .room               (cpl_room),
      .b_seq              (b_seq),
      .b_seq_hash         (b_seq_hash),
      .lookup_valid       (tag.lookup_valid),
      .lookup_ready       (tag.lookup_ready),
      .lookup_tag         (tag.lookup_tag),
      .lookup_requester_id(tag.lookup_requester_id),
      .lookup_completer_id(tag.lookup_completer_id),
      .lookup_port        (tag.lookup_port),
      .lookup_status      (tag.lookup_status),
      .lookup_poisoned    (tag.lookup_poisoned),
      .lookup_byte_count  (tag.lookup_byte_count),
      .lookup_lower_addr  (tag.lookup_lower_addr),
      .lookup_length      (tag.lookup_length),
      .result_valid       (tag.result_valid),
      .result_match       (tag.result_match),
      .result_final       (tag.result_final),
      .result_error       (tag.result_error),
      .result_config      (tag.result_config),
      .result_write       (tag.result_write),
      .result_ctx         (tag.result_ctx),
      .end_ready          (tag.end_ready),
      .end_valid          (tag.end_valid),
      .end_config         (tag.end_config),
      .end_write          (tag.end_write),
      .end_ctx            (tag.end_ctx),
      .mmio_valid         (mmio_rsp_valid),
      .mmio_ready         (mmio_rsp_ready),
      .mmio_slot          (mmio_rsp_slot),
      .mmio_data          (mmio_rsp_data),
      .mmio_error         (mmio_rsp_error),
      .slot               (cpl_slot),
      .info               (cpl_info),
      .st_valid           (st_valid),
      .st_ready           (st_ready),
      .st_data            (st_data),
      .st_id              (st_id),
      .st_rlast           (st_rlast),
      .st_slot            (st_slot),
      .st_slot_last       (st_slot_last),
      .wr_valid           (buf_wr_valid),
      .wr_ready           (buf_wr_ready),
      .wr_addr            (buf_wr_addr),
      .wr_data            (buf_wr_data),
      .done_valid         (done_valid),
      .done_slot          (done_slot),
      .done_error         (done_error),
      .done_resp          (done_resp),
      .cfg_done           (cfg_done),
      .cfg_entry          (cfg_entry),
      .cfg_error          (cfg_error),
      .err_unexpected     (err_unexpected),
      .err_poisoned       (err_poisoned),
      .err_hdr            (cpl_err_hdr),
      .err_port           (cpl_err_port)
  );

  // read buffer and r channel
  logic err_sbe;
  logic err_dbe;

  wk_host_rdbuf u_rdbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (buf_wr_valid),
      .wr_ready    (buf_wr_ready),
      .wr_addr     (buf_wr_addr),
      .wr_data     (buf_wr_data),
      .play_valid  (play_valid),
      .play_ready  (play_ready),
      .play_slot   (play_slot),
      .slot        (play_info_slot),
      .info        (play_info),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_data     (st_data),
      .st_id       (st_id),
      .st_rlast    (st_rlast),
      .st_slot     (st_slot),
      .st_slot_last(st_slot_last),
      .beat_valid  (beat_valid),
      .beat_slot   (beat_slot),
      .beat_last   (beat_last),
      .s_axi_rid   (s_axi_rid),
      .s_axi_rdata (s_axi_rdata),
      .s_axi_rresp (s_axi_rresp),
      .s_axi_rlast (s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .scrub       (scrub),
      .ready       (rdbuf_ready),
      .err_sbe     (err_sbe),
      .err_dbe     (err_dbe)
  );

  // host input
  wk_host_mux u_mux (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid        (wr_req_valid),
      .wr_ready        (wr_req_ready),
      .wr              (wr_req),
      .wr_entered      (wr_entered),
      .rd_valid        (rd_req_valid),
      .rd_ready        (rd_req_ready),
      .rd              (rd_req),
      .cpl_valid       (gen_valid),
      .cpl_ready       (gen_ready),
      .cpl_data        (gen_data),
      .cpl_sop         (gen_sop),
      .cpl_eop         (gen_eop),
      .cpl_nbytes      (gen_nbytes),
      .cpl_meta        (gen_meta),
      .cpl_closed      (gen_closed),
      .msi_valid       (msi.valid),
      .msi_ready       (msi.ready),
      .msi_data        (msi.data),
      .msi_sop         (msi.sop),
      .msi_eop         (msi.eop),
      .msi_nbytes      (msi.nbytes),
      .msi_meta        (msi.meta),
      .ret_valid       (voq_ret.valid),
      .ret_cls         (voq_ret.cls),
      .ret_hdr         (voq_ret.hdr),
      .ret_data        (voq_ret.data),
      .alloc_valid     (tag.alloc_valid),
      .alloc_ready     (tag.alloc_ready),
      .alloc_tag       (tag.alloc_tag),
      .alloc_config    (tag.alloc_config),
      .alloc_write     (tag.alloc_write),
      .alloc_port      (tag.alloc_port),
      .alloc_byte_count(tag.alloc_byte_count),
      .alloc_lower_addr(tag.alloc_lower_addr),
      .alloc_ctx       (tag.alloc_ctx),
      .end_valid       (tag.end_valid),
      .end_tag         (tag.end_tag),
      .enter_valid     (tag.enter_valid),
      .enter_index     (tag.enter_index),
      .drop_valid      (tag.drop_valid),
      .drop_tag        (tag.drop_tag),
      .blocked         (contain.blocked[NUM_ROOT_PORTS-1:0]),
      .epoch_event     (epoch_event_q),
      .stale_out       (stale_out),
      .ended_out       (ended_out),
      .out_valid       (to_voq.valid),
      .out_ready       (to_voq.ready),
      .out_data        (to_voq.data),
      .out_sop         (to_voq.sop),
      .out_eop         (to_voq.eop),
      .out_nbytes      (to_voq.nbytes),
      .out_meta        (to_voq.meta)
  );

  // Output 8 releases a class only while the bridge has room for it. Posted
  // writes can always go, because they wait only on the axi write channel.
  assign host_ready[CLS_P]     = rst_n;
  assign host_ready[CLS_NP]    = np_room;
  assign host_ready[CLS_CPL]   = cpl_room;

  assign to_voq.good           = 1'b1;
  assign to_voq.nullify        = 1'b0;

  // containment is carried out by the voq, the reassembly and the tracker
  assign contain.flush_done    = '0;
  assign contain.reasm_done    = '0;
  assign contain.tags_done     = 1'b0;
  assign contain.discard_pulse = NUM_PORTS'(ended_out) << HOST_PORT;

  // cpu writes dropped for a blocked port, counted at that port
  always_ff @(posedge clk) begin
    if (!rst_n) discard.valid <= 1'b0;
    else discard.valid <= wr_discard;
    discard.port <= wr_discard_port;
  end

  assign discard.kind = DISCARD_POSTED;

  // error events
  logic [1:0] unsupported_held_q;
  logic [1:0] unsupported_waiting;

  // A manager write error that meets an unsupported request completion waits
  // for a later cycle, so that every error gives its own pulse.
  assign unsupported_waiting = unsupported_held_q + 2'(err_write_decerr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse    <= '0;
      err.hdr_valid      <= 1'b0;
      unsupported_held_q <= '0;
    end else begin
      err.event_pulse <= '0;
      err.event_pulse[ERR_UNEXPECTED_CPL] <= err_unexpected;
      err.event_pulse[ERR_POISONED] <= err_poisoned;
      err.event_pulse[ERR_COMPLETER_ABORT] <= err_write_slverr;
      err.event_pulse[ERR_UNSUPPORTED] <= err_unsupported || unsupported_waiting != '0;
      err.event_pulse[ERR_CORR_INTERNAL] <= err_sbe || dma_sbe;
      err.event_pulse[ERR_UNCORR_INTERNAL] <= err_dbe || dma_dbe;
      err.hdr_valid <= err_unexpected || err_poisoned || err_unsupported;
      unsupported_held_q <= unsupported_waiting - 2'(!err_unsupported && unsupported_waiting != '0);
    end
  end

  always_ff @(posedge clk) begin
    err.hdr  <= (err_unexpected || err_poisoned) ? cpl_err_hdr : gen_err_hdr;
    err_port <= cpl_err_port;
  end

  // completer aborts of dma reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_err.event_pulse <= '0;
      dma_err.hdr_valid   <= 1'b0;
    end else begin
      dma_err.event_pulse <= '0;
      dma_err.event_pulse[ERR_COMPLETER_ABORT] <= err_abort;
      dma_err.hdr_valid <= err_abort;
    end
  end

  always_ff @(posedge clk) begin
    dma_err.hdr  <= gen_err_hdr;
    dma_err_port <= gen_err_port;
  end

endmodule
