module wk_cfg
  import wk_pkg::*;
  import wk_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_mmio_if.cfg         mmio,
    wk_port_cfg_if.cfg     port   [NUM_ROOT_PORTS],
    wk_blk_cfg_if.cfg      blk,
    wk_contain_stat_if.cfg contain,
    wk_scrub_stat_if.cfg   scrub,
    wk_blk_stat_if.cfg     stat,
    wk_tlp_if.src          msi,

    output logic irq
);

  localparam logic [31:0] ABSENT = '1;
  localparam logic [31:0] HOST_ID_VALUE = {HOST_DEVICE_ID, VENDOR_ID};
  localparam logic [31:0] HOST_CLASS_VALUE = 32'h0600_0001;
  localparam logic [9:0] DW_ID = 10'h000;
  localparam logic [9:0] DW_CLASS = 10'h002;

  // one access at a time, answered two cycles after it is taken
  logic        busy_q;
  logic        access_q;
  logic        write_q;
  logic        ecam_q;
  logic [27:2] addr_q;
  logic [31:0] wdata_q;
  logic [ 3:0] be_q;
  logic        accept;

  assign mmio.ready = rst_n && !busy_q;
  assign accept     = mmio.req && mmio.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      access_q       <= 1'b0;
      mmio.rsp_valid <= 1'b0;
    end else begin
      access_q       <= accept;
      mmio.rsp_valid <= access_q;
      if (accept) busy_q <= 1'b1;
      else if (mmio.rsp_valid) busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      write_q <= mmio.write;
      ecam_q  <= mmio.ecam;
      addr_q  <= mmio.addr[27:2];
      wdata_q <= mmio.wdata;
      be_q    <= mmio.be;
    end
  end

  // function decode, bus 0 only
  logic [               7:0] bus;
  logic [               4:0] device;
  logic [               2:0] function_number;
  logic [               9:0] cfg_dword;
  logic [              13:0] reg_dword;
  logic                      host_hit;
  logic [NUM_ROOT_PORTS-1:0] port_hit;
  logic                      blk_hit;

  assign bus             = addr_q[27:20];
  assign device          = addr_q[19:15];
  assign function_number = addr_q[14:12];
  assign cfg_dword       = addr_q[11:2];
  assign reg_dword       = addr_q[15:2];
  assign host_hit        = ecam_q && bus == '0 && function_number == '0 && device == '0;
  assign blk_hit         = !ecam_q;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_hit
    assign port_hit[p] = ecam_q && bus == '0 && function_number == '0 && device == 5'(p + 1);
  end

  // root ports
  logic [NUM_ROOT_PORTS-1:0][31:0] port_rdata;
  logic [NUM_ROOT_PORTS-1:0]       msi_enabled;
  logic [NUM_ROOT_PORTS-1:0][63:2] msi_addr;
  logic [NUM_ROOT_PORTS-1:0][15:0] msi_data;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    wk_cfg_port #(
        .PORT(p)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .access          (access_q && port_hit[p]),
        .write           (write_q),
        .dword           (cfg_dword),
        .wdata           (wdata_q),
        .be              (be_q),
        .rdata           (port_rdata[p]),
        .port            (port[p]),
        .err_mask        (contain.err_mask[p]),
        .err_severity    (contain.err_severity[p]),
        .err_contain_en  (contain.err_contain_en[p]),
        .report_en       (contain.report_en[p]),
        .root_en         (contain.root_en[p]),
        .hot_reset       (contain.hot_reset[p]),
        .err_status_clear(contain.err_status_clear[p]),
        .hdr_log_clear   (contain.hdr_log_clear[p]),
        .release_port    (contain.release_port[p]),
        .trigger         (contain.trigger[p]),
        .count_clear     (contain.count_clear[p]),
        .err_status      (contain.err_status[p]),
        .log_first       (contain.log_first[p]),
        .log_has_header  (contain.log_has_header[p]),
        .log_valid       (contain.log_valid[p]),
        .log_header      (contain.log_header[p]),
        .count           (contain.count[p]),
        .contained       (contain.contained[p]),
        .seq_active      (contain.seq_active[p]),
        .step            (contain.step[p]),
        .reason          (contain.reason[p]),
        .forced          (contain.forced[p]),
        .incomplete      (contain.incomplete[p]),
        .devsta_set      (contain.devsta_set[p]),
        .msi_enabled     (msi_enabled[p]),
        .msi_addr        (msi_addr[p]),
        .msi_data        (msi_data[p])
    );
  end

  // block registers
  logic [31:0] blk_rdata;

  wk_cfg_blk u_blk (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (access_q && blk_hit),
      .write         (write_q),
      .dword         (reg_dword),
      .wdata         (wdata_q),
      .be            (be_q),
      .rdata         (blk_rdata),
      .blk           (blk),
      .scrub         (scrub),
      .stat          (stat),
      .port_error    (contain.port_error),
      .port_contained(contain.port_contained),
      .host_error    (contain.host_error),
      .irq           (irq)
  );

  // Absent functions read all ones with a successful response, the value a
  // configuration read of a missing device returns, so enumeration skips them.
  logic [31:0] rdata;

  always_comb begin
    rdata = ABSENT;
    if (blk_hit) begin
      rdata = blk_rdata;
    end else if (host_hit) begin
      rdata = '0;
      if (cfg_dword == DW_ID) rdata = HOST_ID_VALUE;
      if (cfg_dword == DW_CLASS) rdata = HOST_CLASS_VALUE;
    end else begin
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (port_hit[p]) rdata = port_rdata[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (access_q) mmio.rdata <= rdata;
  end

  assign mmio.rsp_err = 1'b0;

  // msi of a contained port
  wk_cfg_msi u_msi (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (contain.msi_req),
      .req_port(contain.msi_port),
      .done    (contain.msi_done),
      .enabled (msi_enabled),
      .addr    (msi_addr),
      .data    (msi_data),
      .msi     (msi)
  );

endmodule
