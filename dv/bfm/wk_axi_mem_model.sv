module wk_axi_mem_model
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_axi_pkg::*;
#(
    parameter int ID_W = AXI_MGR_ID_W
) (
    input logic clk,
    input logic rst_n,

    input  logic [      ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [      ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [      ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [      ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  /* verilator no_inline_module */

  wk_axi_txn aw_q[$];
  wk_axi_txn b_q[$];
  longint unsigned b_ready[$];
  wk_axi_txn ar_q[$];
  longint unsigned ar_due[$];
  wk_axi_txn r_txn;
  int r_last_id;

  // write beats, which AXI lets arrive before their address
  logic [AXI_DATA_W-1:0] w_data_q[$];
  logic [AXI_STRB_W-1:0] w_strb_q[$];
  logic w_last_q[$];
  longint unsigned w_cycle_q[$];

  // previous cycle, for the valid-hold checks
  logic aw_pending;
  logic w_pending;
  logic ar_pending;
  logic [AXI_ADDR_W-1:0] awaddr_held;
  logic [AXI_ADDR_W-1:0] araddr_held;
  logic [AXI_DATA_W-1:0] wdata_held;

  function automatic void check_request(wk_axi_txn txn);
    longint unsigned first = txn.addr;
    longint unsigned last = txn.addr + 16 * (longint'(txn.len) + 1) - 1;
    if (txn.size != 4) error($sformatf("m_axi %s: size must be 4", txn.sprint()));
    if (txn.burst != 2'd1) error($sformatf("m_axi %s: burst must be INCR", txn.sprint()));
    if (txn.addr[3:0] != 4'h0)
      error($sformatf("m_axi %s: address not a multiple of 16", txn.sprint()));
    if ((first >> 12) != (last >> 12)) error($sformatf("m_axi %s: crosses 4 KB", txn.sprint()));
  endfunction

  function automatic void reset_model();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    w_cycle_q.delete();
    b_q.delete();
    b_ready.delete();
    ar_q.delete();
    ar_due.delete();
    r_txn = null;
    r_last_id = -1;
  endfunction

  // the burst that takes the next R beat: the oldest in order mode, otherwise a random one of
  // the oldest ready burst of each ID
  function automatic int pick_read(wk_mem_ctl m);
    int choices[$];
    bit seen[int];
    foreach (ar_q[i]) begin
      if (!m.reorder && i > 0) break;
      if (seen.exists(ar_q[i].id)) continue;
      seen[ar_q[i].id] = 1'b1;
      if (ar_due[i] <= cycle) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  always @(posedge clk) begin
    wk_mem_ctl m;
    m = mem;
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      aw_pending <= 1'b0;
      w_pending <= 1'b0;
      ar_pending <= 1'b0;
      reset_model();
      if (awvalid || wvalid || arvalid) error("m_axi valid asserted during reset");
    end else begin

      // valid must hold with stable payload until its handshake
      if (aw_pending && (!awvalid || awaddr != awaddr_held))
        error("m_axi AW changed before its handshake");
      if (w_pending && (!wvalid || wdata != wdata_held))
        error("m_axi W changed before its handshake");
      if (ar_pending && (!arvalid || araddr != araddr_held))
        error("m_axi AR changed before its handshake");
      aw_pending  <= awvalid && !awready;
      w_pending   <= wvalid && !wready;
      ar_pending  <= arvalid && !arready;
      awaddr_held <= awaddr;
      wdata_held  <= wdata;
      araddr_held <= araddr;

      // write address
      if (awvalid && awready) begin
        automatic wk_axi_txn txn = new();
        txn.write = 1'b1;
        txn.id = int'(awid);
        txn.addr = awaddr;
        txn.len = int'(awlen);
        txn.size = int'(awsize);
        txn.burst = awburst;
        txn.t_addr = cycle;
        txn.addr_done = 1'b1;
        check_request(txn);
        aw_q.push_back(txn);
      end

      // write data, in address order
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
        w_last_q.push_back(wlast);
        w_cycle_q.push_back(cycle);
      end
      while (aw_q.size() != 0 && w_data_q.size() != 0) begin
        automatic wk_axi_txn txn = aw_q[0];
        automatic bit last_beat = txn.data.size() == txn.len;
        automatic logic beat_last = w_last_q.pop_front();
        txn.data.push_back(w_data_q.pop_front());
        txn.strb.push_back(w_strb_q.pop_front());
        txn.beat_cycle.push_back(w_cycle_q.pop_front());
        if (beat_last != last_beat)
          error($sformatf("m_axi %s: wlast on beat %0d", txn.sprint(), txn.data.size() - 1));
        if (last_beat) begin
          automatic logic [1:0] resp = 2'b00;
          void'(aw_q.pop_front());
          for (int beat = 0; beat <= txn.len; beat++) begin
            automatic longint unsigned base = txn.addr + 16 * longint'(beat);
            automatic logic [1:0] beat_resp = m.resp_at(base);
            if (beat_resp != 2'b00) resp = beat_resp;
            else
              for (int k = 0; k < 16; k++)
              if (txn.strb[beat][k]) m.store[base+longint'(k)] = txn.data[beat][8*k+:8];
          end
          txn.resp.push_back(resp);
          txn.t_data = cycle;
          txn.data_done = 1'b1;
          b_q.push_back(txn);
          b_ready.push_back(cycle + longint'(m.b_delay));
        end
      end

      // write response
      if (bvalid && bready) begin
        automatic wk_axi_txn txn = b_q.pop_front();
        void'(b_ready.pop_front());
        txn.t_resp = cycle;
        txn.done   = 1'b1;
        txn.responses++;
        m.writes_done++;
        mem_write_log.push_back(txn);
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_q.size() != 0 && b_ready[0] <= cycle && $urandom_range(99) < m.b_valid_pct) begin
          bvalid <= 1'b1;
          bid <= ID_W'(b_q[0].id);
          bresp <= b_q[0].resp[0];
        end
      end

      // read address
      if (arvalid && arready) begin
        automatic wk_axi_txn txn = new();
        automatic int jitter = m.reorder ? $urandom_range(m.r_jitter) : 0;
        bit ids[int];
        txn.write = 1'b0;
        txn.id = int'(arid);
        txn.addr = araddr;
        txn.len = int'(arlen);
        txn.size = int'(arsize);
        txn.burst = arburst;
        txn.t_addr = cycle;
        txn.addr_done = 1'b1;
        check_request(txn);
        ids.delete();
        foreach (ar_q[i]) ids[ar_q[i].id] = 1'b1;
        if (ids.size() != 0 && !ids.exists(txn.id)) m.ar_overlapped++;
        ids[txn.id] = 1'b1;
        if (ids.size() > m.ar_ids_max) m.ar_ids_max = ids.size();
        if (m.first_ar == 0) m.first_ar = cycle;
        if (!m.reads_started.exists(txn.id)) m.reads_started[txn.id] = 0;
        m.reads_started[txn.id]++;
        ar_q.push_back(txn);
        ar_due.push_back(cycle + longint'(m.r_delay + jitter));
        mem_read_log.push_back(txn);
      end

      // read data, beats of one burst in order and bursts of one ID in AR order
      if (rvalid && rready) begin
        automatic wk_axi_txn txn = r_txn;
        txn.beat_cycle.push_back(cycle);
        m.r_beats++;
        m.last_r = cycle;
        if (txn.beat_cycle.size() > txn.len) begin
          foreach (ar_q[i])
          if (ar_q[i] == txn) begin
            ar_q.delete(i);
            ar_due.delete(i);
            break;
          end
          txn.t_resp = cycle;
          txn.done = 1'b1;
          txn.responses++;
          m.reads_done++;
        end
      end
      if (!rvalid || rready) begin
        automatic int chosen = -1;
        rvalid <= 1'b0;
        if (ar_q.size() != 0 && !m.hold_r && $urandom_range(99) < m.r_valid_pct)
          chosen = pick_read(m);
        if (chosen >= 0) begin
          automatic wk_axi_txn txn = ar_q[chosen];
          automatic int beat_index = txn.beat_cycle.size();
          automatic longint unsigned base = txn.addr + 16 * longint'(beat_index);
          logic [AXI_DATA_W-1:0] beat;
          automatic logic [1:0] resp = m.resp_at(base);
          for (int k = 0; k < 16; k++) beat[8*k+:8] = m.peek(base + longint'(k));
          if (resp != 2'b00) beat = '1;
          if (r_last_id >= 0 && r_last_id != txn.id) m.r_id_switches++;
          r_last_id = txn.id;
          txn.data.push_back(beat);
          txn.resp.push_back(resp);
          r_txn = txn;
          rvalid <= 1'b1;
          rid <= ID_W'(txn.id);
          rdata <= beat;
          rresp <= resp;
          rlast <= beat_index == txn.len;
        end
      end

      awready <= !m.hold_aw && $urandom_range(99) < m.aw_ready_pct;
      wready  <= $urandom_range(99) < m.w_ready_pct;
      arready <= !m.hold_ar && $urandom_range(99) < m.ar_ready_pct;
    end
  end

endmodule
