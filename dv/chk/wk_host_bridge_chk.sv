module wk_host_bridge_chk
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_SUB_ID_W-1:0] s_axi_awid,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic [AXI_SUB_ID_W-1:0] s_axi_bid,
    input logic [             1:0] s_axi_bresp,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [AXI_SUB_ID_W-1:0] s_axi_arid,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic [AXI_SUB_ID_W-1:0] s_axi_rid,
    input logic [  AXI_DATA_W-1:0] s_axi_rdata,
    input logic [             1:0] s_axi_rresp,
    input logic                    s_axi_rlast,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready,

    input logic [AXI_MGR_ID_W-1:0] m_axi_awid,
    input logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic                    m_axi_bready,
    input logic [AXI_MGR_ID_W-1:0] m_axi_arid,
    input logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [             7:0] m_axi_arlen,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [AXI_MGR_ID_W-1:0] m_axi_rid,
    input logic                    m_axi_rlast,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,

    wk_tlp_if.src    to_voq,
    wk_tlp_if.dst    from_reasm,
    wk_tag_if.bridge tag,

    input logic [NUM_CLASSES-1:0] host_ready
);

  localparam int IDS = 1 << AXI_SUB_ID_W;
  localparam int COUNT_W = 10;

  logic [IDS-1:0][COUNT_W-1:0] writes_open_q;
  logic [IDS-1:0][COUNT_W-1:0] reads_open_q;

  // bursts accepted and not yet answered, per id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open_q <= '0;
      reads_open_q  <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        writes_open_q[id] <= writes_open_q[id]
            + COUNT_W'(s_axi_awvalid && s_axi_awready && s_axi_awid == AXI_SUB_ID_W'(id))
            - COUNT_W'(s_axi_bvalid && s_axi_bready && s_axi_bid == AXI_SUB_ID_W'(id));
        reads_open_q[id] <= reads_open_q[id]
            + COUNT_W'(s_axi_arvalid && s_axi_arready && s_axi_arid == AXI_SUB_ID_W'(id))
            - COUNT_W'(s_axi_rvalid && s_axi_rready && s_axi_rlast && s_axi_rid == AXI_SUB_ID_W'(id));
      end
    end
  end

  // manager read bursts accepted and not yet ended, per id
  localparam int MGR_IDS = 1 << AXI_MGR_ID_W;

  logic [MGR_IDS-1:0][COUNT_W-1:0] mgr_reads_q;
  logic [MGR_IDS-1:0]              mgr_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mgr_reads_q <= '0;
    end else begin
      for (int id = 0; id < MGR_IDS; id++) begin
        mgr_reads_q[id] <= mgr_reads_q[id]
            + COUNT_W'(m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_MGR_ID_W'(id))
            - COUNT_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == AXI_MGR_ID_W'(id));
      end
    end
  end

  always_comb begin
    for (int id = 0; id < MGR_IDS; id++) mgr_busy[id] = mgr_reads_q[id] != '0;
  end

  // no transfer is taken while the bridge is in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_arready &&
                                             !s_axi_bvalid && !s_axi_rvalid && !m_axi_awvalid &&
                                             !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready &&
                                             !m_axi_bready && !from_reasm.ready && !to_voq.valid)
  else $error("wk_host_bridge: handshake active in reset");

  // subordinate responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("wk_host_bridge: write response changed while stalled");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ))
  else $error("wk_host_bridge: read data changed while stalled");

  // responses only for bursts of their id that are open
  a_b_has_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> writes_open_q[s_axi_bid] != '0)
  else $error("wk_host_bridge: write response for an id with no open write");

  a_r_has_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> reads_open_q[s_axi_rid] != '0)
  else $error("wk_host_bridge: read data for an id with no open read");

  // manager requests hold until taken
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("wk_host_bridge: write address changed while stalled");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("wk_host_bridge: write data changed while stalled");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("wk_host_bridge: read address changed while stalled");

  // host input: one new tlp in two cycles, and a tag only when one is offered
  a_sop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      to_voq.valid && to_voq.ready && to_voq.sop |=> !(to_voq.valid && to_voq.ready && to_voq.sop))
  else $error("wk_host_bridge: two new tlps in consecutive cycles");

  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n) tag.alloc_valid |-> tag.alloc_ready)
  else $error("wk_host_bridge: tag taken while none was offered");

  a_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag.lookup_valid && !tag.lookup_ready |=> tag.lookup_valid && $stable(
      tag.lookup_tag
  ))
  else $error("wk_host_bridge: lookup withdrawn before it was taken");

  // manager reads use 16 plus the root port that asked
  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid >= 5'd16 && m_axi_arid < 5'(16 + NUM_ROOT_PORTS))
  else $error("wk_host_bridge: manager read with an id of no root port");

  a_read_data_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> mgr_busy[m_axi_rid])
  else $error("wk_host_bridge: read data for an id with no read outstanding");

  // open transfers and output 8's offer at the cycle given by +host_state=CYCLE
  longint unsigned state_cycle;
  longint unsigned cycles = 0;

  initial if (!$value$plusargs("host_state=%d", state_cycle)) state_cycle = 0;

  always @(posedge clk) begin
    cycles++;
    if (state_cycle != 0 && cycles == state_cycle) begin
      int writes;
      int reads;
      writes = 0;
      reads  = 0;
      for (int id = 0; id < IDS; id++) begin
        writes += int'(writes_open_q[id]);
        reads += int'(reads_open_q[id]);
      end
      $display("host bridge: cpu writes open %0d, cpu reads open %0d", writes, reads);
      for (int id = 0; id < MGR_IDS; id++) begin
        if (mgr_reads_q[id] != '0)
          $display("  manager reads open on id %0d: %0d", id, mgr_reads_q[id]);
      end
      $display("  output 8 valid %0d ready %0d, host ready %b, input 8 valid %0d ready %0d",
               from_reasm.valid, from_reasm.ready, host_ready, to_voq.valid, to_voq.ready);
      $display("  manager aw %0d w %0d ar %0d bready %0d rready %0d", m_axi_awvalid, m_axi_wvalid,
               m_axi_arvalid, m_axi_bready, m_axi_rready);
    end
  end

endmodule
