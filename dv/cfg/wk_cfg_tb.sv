module wk_cfg_tb;
  import wk_pkg::*;
  import wk_reg_pkg::*;
  import wk_cfg_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int RESPONSE_CYCLES = 8;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  string  test_name;

  wk_mmio_if mmio ();
  wk_port_cfg_if port[NUM_ROOT_PORTS] ();
  wk_blk_cfg_if blk ();
  wk_contain_stat_if contain ();
  wk_scrub_stat_if scrub ();
  wk_blk_stat_if stat ();
  wk_tlp_if msi ();
  logic irq;

  wk_cfg dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .mmio   (mmio),
      .port   (port),
      .blk    (blk),
      .contain(contain),
      .scrub  (scrub),
      .stat   (stat),
      .msi    (msi),
      .irq    (irq)
  );

  `include "wk_cfg_chk_bind.svh"

  cfg_model model;

  // clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired in %s at cycle %0d", test_name, cycle);
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // stand-in state of the boundary, the containment unit and the scrubber
  logic [NUM_ROOT_PORTS-1:0]              link_up;
  logic [NUM_ROOT_PORTS-1:0][        1:0] link_rate;
  logic [NUM_ROOT_PORTS-1:0][        1:0] link_width;
  logic [NUM_ROOT_PORTS-1:0]              dl_active;

  // datapath outputs, gathered because an interface array takes no variable index
  logic [NUM_ROOT_PORTS-1:0][      31:20] out_mem_base;
  logic [NUM_ROOT_PORTS-1:0][      31:20] out_mem_limit;
  logic [NUM_ROOT_PORTS-1:0][      63:20] out_pref_base;
  logic [NUM_ROOT_PORTS-1:0][      63:20] out_pref_limit;
  logic [NUM_ROOT_PORTS-1:0][        7:0] out_sec_bus;
  logic [NUM_ROOT_PORTS-1:0][        7:0] out_sub_bus;
  logic [NUM_ROOT_PORTS-1:0]              out_mem_enable;
  logic [NUM_ROOT_PORTS-1:0]              out_bus_master;
  logic [NUM_ROOT_PORTS-1:0]              out_hot_reset;
  logic [NUM_ROOT_PORTS-1:0][        1:0] out_mps;
  logic [NUM_ROOT_PORTS-1:0]              out_rcb_128;
  logic [NUM_ROOT_PORTS-1:0]              out_ido_req_en;
  logic [NUM_ROOT_PORTS-1:0]              out_ido_cpl_en;
  logic [NUM_ROOT_PORTS-1:0]              out_link_disable;
  logic [NUM_ROOT_PORTS-1:0][NUM_ERR-1:0] out_err_mask;
  logic [NUM_ROOT_PORTS-1:0][NUM_ERR-1:0] out_err_contain_en;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    assign port[p].link_up       = link_up[p];
    assign port[p].rate          = wk_rate_e'(link_rate[p]);
    assign port[p].width         = wk_width_e'(link_width[p]);
    assign port[p].dl_active     = dl_active[p];
    assign port[p].training      = 1'b0;

    assign out_mem_base[p]       = port[p].mem_base;
    assign out_mem_limit[p]      = port[p].mem_limit;
    assign out_pref_base[p]      = port[p].pref_base;
    assign out_pref_limit[p]     = port[p].pref_limit;
    assign out_sec_bus[p]        = port[p].sec_bus;
    assign out_sub_bus[p]        = port[p].sub_bus;
    assign out_mem_enable[p]     = port[p].mem_enable;
    assign out_bus_master[p]     = port[p].bus_master;
    assign out_hot_reset[p]      = port[p].hot_reset;
    assign out_mps[p]            = port[p].mps;
    assign out_rcb_128[p]        = port[p].rcb_128;
    assign out_ido_req_en[p]     = port[p].ido_req_en;
    assign out_ido_cpl_en[p]     = port[p].ido_cpl_en;
    assign out_link_disable[p]   = port[p].link_disable;
    assign out_err_mask[p]       = port[p].err_mask;
    assign out_err_contain_en[p] = port[p].err_contain_en;
  end

  task automatic clear_stand_ins();
    link_up                 = '0;
    link_rate               = '0;
    link_width              = '0;
    dl_active               = '0;
    contain.err_status      = '0;
    contain.log_first       = '0;
    contain.log_has_header  = '0;
    contain.log_valid       = '0;
    contain.log_header      = '0;
    contain.count           = '0;
    contain.contained       = '0;
    contain.seq_active      = '0;
    contain.step            = '{default: CONTAIN_IDLE};
    contain.reason          = '0;
    contain.forced          = '0;
    contain.incomplete      = '0;
    contain.devsta_set      = '0;
    contain.port_error      = '0;
    contain.port_contained  = '0;
    contain.host_error      = 1'b0;
    contain.msi_req         = 1'b0;
    contain.msi_port        = '0;
    scrub.passes            = '0;
    scrub.ecc_corrected     = '0;
    scrub.ecc_uncorrectable = '0;
    scrub.ecc_last          = '0;
    scrub.upset_status      = '0;
    scrub.upset_count       = '0;
    scrub.upset_last        = '0;
    scrub.dbe_event         = 1'b0;
    scrub.upset_event       = 1'b0;
    stat.timeslot           = 1'b0;
    stat.grants             = '0;
    stat.weight_sum         = '0;
    stat.revoked            = '0;
    stat.claims             = '0;
    stat.host_discard       = 1'b0;
    stat.host_timeout       = 1'b0;
    stat.host_write_error   = 1'b0;
    stat.host_uncorr        = 1'b0;
    stat.host_stale         = '0;
    stat.peer_aged          = '0;
    stat.peer_aged_port     = '0;
    stat.peer_aged_requester = '0;
    stat.peer_aged_tag      = '0;
    msi.ready               = 1'b1;
  endtask

  function automatic port_state_t state_of(int p);
    port_state_t state;
    state.link_up        = link_up[p];
    state.rate           = link_rate[p];
    state.width          = link_width[p];
    state.dl_active      = dl_active[p];
    state.err_status     = contain.err_status[p];
    state.log_first      = contain.log_first[p];
    state.log_has_header = contain.log_has_header[p];
    state.log_valid      = contain.log_valid[p];
    for (int dw = 0; dw < 4; dw++) state.log_header[dw] = contain.log_header[p][dw];
    for (int k = 0; k < NUM_COUNTERS; k++) state.count[k] = contain.count[p][k];
    state.contained  = contain.contained[p];
    state.seq_active = contain.seq_active[p];
    state.step       = contain.step[p];
    state.reason     = contain.reason[p];
    state.forced     = contain.forced[p];
    state.incomplete = contain.incomplete[p];
    return state;
  endfunction

  // write strobes seen at the unit's outputs
  int                        retrain_seen            [NUM_ROOT_PORTS];
  int                        trigger_seen            [NUM_ROOT_PORTS];
  int                        release_seen            [NUM_ROOT_PORTS];
  int                        log_clear_seen          [NUM_ROOT_PORTS];
  logic [       NUM_ERR-1:0] status_clear_seen       [NUM_ROOT_PORTS];
  int                        status_clear_pulses     [NUM_ROOT_PORTS];
  int                        count_clear_seen        [NUM_ROOT_PORTS] [NUM_COUNTERS];
  int                        ecc_last_clear_seen;
  int                        upset_last_clear_seen;
  logic [               7:0] upset_status_clear_seen;
  logic [NUM_ROOT_PORTS-1:0] retrain_now;

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_retrain
    assign retrain_now[p] = port[p].retrain;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (retrain_now[p]) retrain_seen[p]++;
        if (contain.trigger[p]) trigger_seen[p]++;
        if (contain.release_port[p]) release_seen[p]++;
        if (contain.hdr_log_clear[p]) log_clear_seen[p]++;
        if (contain.err_status_clear[p] != '0) begin
          status_clear_seen[p] |= contain.err_status_clear[p];
          status_clear_pulses[p]++;
        end
        for (int k = 0; k < NUM_COUNTERS; k++)
        if (contain.count_clear[p][k]) count_clear_seen[p][k]++;
      end
      if (scrub.ecc_last_clear) ecc_last_clear_seen++;
      if (scrub.upset_last_clear) upset_last_clear_seen++;
      upset_status_clear_seen |= scrub.upset_status_clear;
    end
  end

  task automatic clear_seen();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      retrain_seen[p] = 0;
      trigger_seen[p] = 0;
      release_seen[p] = 0;
      log_clear_seen[p] = 0;
      status_clear_seen[p] = '0;
      status_clear_pulses[p] = 0;
      for (int k = 0; k < NUM_COUNTERS; k++) count_clear_seen[p][k] = 0;
    end
    ecc_last_clear_seen = 0;
    upset_last_clear_seen = 0;
    upset_status_clear_seen = '0;
  endtask

  // register accesses through the host bridge port
  task automatic mmio_access(input bit write, input bit ecam, input bit [27:0] addr,
                             input bit [31:0] wdata, input bit [3:0] be, output bit [31:0] rdata);
    int waited = 0;
    @(posedge clk);
    mmio.req   <= 1'b1;
    mmio.write <= write;
    mmio.ecam  <= ecam;
    mmio.addr  <= addr;
    mmio.wdata <= wdata;
    mmio.be    <= be;
    do @(posedge clk); while (!mmio.ready);
    mmio.req   <= 1'b0;
    mmio.wdata <= 'x;
    while (!mmio.rsp_valid) begin
      @(posedge clk);
      if (++waited > RESPONSE_CYCLES) begin
        fail($sformatf("no response to the access at %h", addr));
        break;
      end
    end
    rdata = mmio.rdata;
    if (mmio.rsp_err) fail($sformatf("error response to the access at %h", addr));
  endtask

  function automatic bit [27:0] ecam_addr(int bus, int device, int fn, int offset);
    return {8'(bus), 5'(device), 3'(fn), 12'(offset)};
  endfunction

  task automatic cfg_read(int bus, int device, int fn, int offset, output bit [31:0] data);
    mmio_access(0, 1, ecam_addr(bus, device, fn, offset & ~3), 0, 4'hF, data);
  endtask

  task automatic cfg_write(int bus, int device, int fn, int offset, bit [31:0] data, bit [3:0] be);
    bit [31:0] unused;
    mmio_access(1, 1, ecam_addr(bus, device, fn, offset & ~3), data, be, unused);
    if (bus == 0 && fn == 0 && device >= 1 && device <= NUM_ROOT_PORTS) begin
      model.port_write(device - 1, (offset & 'hFFF) / 4, data, be);
    end
  endtask

  task automatic reg_read(int offset, output bit [31:0] data);
    mmio_access(0, 0, 28'(offset & ~3), 0, 4'hF, data);
  endtask

  task automatic reg_write(int offset, bit [31:0] data, bit [3:0] be);
    bit [31:0] unused;
    mmio_access(1, 0, 28'(offset & ~3), data, be, unused);
    if (offset < BLK_DWORDS * 4) model.blk_write(offset / 4, data, be);
  endtask

  // checked reads against the model
  task automatic check_port(int p, int offset);
    bit [31:0] data;
    bit [31:0] expected;
    cfg_read(0, p + 1, 0, offset, data);
    expected = (offset < CFG_DWORDS * 4) ? model.port_read(p, offset / 4, state_of(p)) : 0;
    if (data !== expected) begin
      fail($sformatf("port %0d offset %03h read %08h, expected %08h", p, offset, data, expected));
    end
  endtask

  task automatic check_blk(int offset);
    bit [31:0] data;
    bit [31:0] expected;
    reg_read(offset, data);
    expected = (offset < BLK_DWORDS * 4) ?
        model.blk_read(offset / 4, scrub.ecc_last, scrub.upset_status, scrub.upset_last) : 0;
    if (data !== expected) begin
      fail($sformatf("block register %03h read %08h, expected %08h", offset, data, expected));
    end
  endtask

  task automatic check_value(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s is %0h, expected %0h", what, seen, expected));
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    mmio.req <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    model.reset();
  endtask

  // msi sink
  typedef struct {
    bit [BEAT_W-1:0] data;
    bit              sop;
    bit              eop;
    int              nbytes;
    wk_tlp_meta_t    meta;
  } beat_t;

  beat_t msi_beats[$];
  int    msi_ready_percent = 100;

  always @(posedge clk) begin
    if (rst_n && msi.valid && msi.ready) begin
      msi_beats.push_back('{data: msi.data, sop: msi.sop, eop: msi.eop, nbytes: msi.nbytes,
                          meta: msi.meta});
    end
    msi.ready <= ($urandom_range(99) < msi_ready_percent);
  end

  `include "wk_cfg_tb_tests.svh"

  initial begin
    model = new();
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    mmio.req = 1'b0;
    mmio.write = 1'b0;
    mmio.ecam = 1'b0;
    mmio.addr = '0;
    mmio.wdata = '0;
    mmio.be = '0;
    clear_stand_ins();
    clear_seen();
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    reset_dut(4);
    wait_cycles(2);

    case (test_name)
      "reset_values": test_reset_values();
      "access_types": test_access_types();
      "enumeration": test_enumeration();
      "datapath_outputs": test_datapath_outputs();
      "absent_functions": test_absent_functions();
      "counters": test_counters();
      "interrupts": test_interrupts();
      "msi": test_msi();
      "reset_first_cycle": test_reset_first_cycle();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(8);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
