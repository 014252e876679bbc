localparam int LAST_PORT_OFFSET = 'h14C;
localparam int LAST_BLK_OFFSET = 'h0FC;

// offsets beyond the implemented registers that must read zero
int far_offsets[] = '{'h058, 'h05C, 'h094, 'h098, 'h09C, 'h0FC, 'h14C, 'h150, 'h200, 'h800, 'hFFC};

// datapath outputs against the stored images of the model
task automatic check_outputs(int p);
  bit    [31:0] bus = model.port_image[p]['h018/4];
  bit    [31:0] mem = model.port_image[p]['h020/4];
  bit    [31:0] pref = model.port_image[p]['h024/4];
  bit    [31:0] bridge = model.port_image[p]['h03C/4];
  bit    [31:0] devctl = model.port_image[p]['h068/4];
  bit    [31:0] lnkctl = model.port_image[p]['h070/4];
  bit    [31:0] command = model.port_image[p]['h004/4];
  bit    [31:0] devctl2 = model.port_image[p]['h088/4];
  string        name = $sformatf("port %0d ", p);

  check_value({name, "mem_base"}, out_mem_base[p], mem[15:4]);
  check_value({name, "mem_limit"}, out_mem_limit[p], mem[31:20]);
  check_value({name, "pref_base"}, out_pref_base[p], {model.port_image[p]['h028/4], pref[15:4]});
  check_value({name, "pref_limit"}, out_pref_limit[p], {model.port_image[p]['h02C/4], pref[31:20]});
  check_value({name, "sec_bus"}, out_sec_bus[p], bus[15:8]);
  check_value({name, "sub_bus"}, out_sub_bus[p], bus[23:16]);
  check_value({name, "mem_enable"}, out_mem_enable[p], command[1]);
  check_value({name, "bus_master"}, out_bus_master[p], command[2]);
  check_value({name, "hot_reset"}, out_hot_reset[p], bridge[22]);
  check_value({name, "mps"}, out_mps[p], devctl[7:5]);
  check_value({name, "rcb_128"}, out_rcb_128[p], lnkctl[3]);
  check_value({name, "ido_req_en"}, out_ido_req_en[p], devctl2[8]);
  check_value({name, "ido_cpl_en"}, out_ido_cpl_en[p], devctl2[9]);
  check_value({name, "link_disable"}, out_link_disable[p],
              contain.contained[p] || lnkctl[4] || bridge[22]);
  check_value({name, "err_mask"}, out_err_mask[p], model.port_image[p]['h10C/4][23:0]);
  check_value({name, "err_contain_en"}, out_err_contain_en[p], model.port_image[p]['h114/4][23:0]);
  check_value({name, "report_en"}, contain.report_en[p], devctl[3:0]);
  check_value({name, "root_en"}, contain.root_en[p], model.port_image[p]['h07C/4][2:0]);
  check_value({name, "contain hot_reset"}, contain.hot_reset[p], bridge[22]);
  check_value({name, "contain err_mask"}, contain.err_mask[p], model.port_image[p]['h10C/4][23:0]);
  check_value({name, "err_severity"}, contain.err_severity[p], model.port_image[p]['h110/4][23:0]);
  check_value({name, "contain err_contain_en"}, contain.err_contain_en[p],
              model.port_image[p]['h114/4][23:0]);
endtask

task automatic check_blk_outputs();
  check_value("prescale", blk.prescale, model.blk_image['h010/4][15:0]);
  check_value("cpl_timeout", blk.cpl_timeout, model.blk_image['h014/4][23:0]);
  check_value("claim_wait", blk.claim_wait, model.blk_image['h018/4][15:0]);
  check_value("stall_limit", blk.stall_limit, model.blk_image['h01C/4][15:0]);
  check_value("scrub_enable", blk.scrub_enable, model.blk_image['h020/4][0]);
endtask

task automatic check_all_port(int p);
  for (int offset = 0; offset <= LAST_PORT_OFFSET; offset += 4) check_port(p, offset);
  foreach (far_offsets[i]) check_port(p, far_offsets[i]);
endtask

task automatic check_host_bridge();
  bit [31:0] data;
  for (int offset = 0; offset < 'h100; offset += 4) begin
    bit [31:0] expected = 0;
    if (offset == 0) expected = 32'h5740_1234;
    if (offset == 8) expected = 32'h0600_0001;
    cfg_read(0, 0, 0, offset, data);
    if (data !== expected)
      fail($sformatf("host bridge %03h read %08h, expected %08h", offset, data, expected));
  end
endtask

// random contents of the containment and scrubber stand-ins
task automatic randomize_stand_ins();
  for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
    contain.err_status[p]     = NUM_ERR'($urandom);
    contain.log_first[p]      = 5'($urandom);
    contain.log_has_header[p] = 1'($urandom);
    contain.log_valid[p]      = 1'($urandom);
    for (int dw = 0; dw < 4; dw++) contain.log_header[p][dw] = $urandom;
    for (int k = 0; k < NUM_COUNTERS; k++) contain.count[p][k] = $urandom;
    contain.contained[p]  = 1'($urandom);
    contain.seq_active[p] = 1'($urandom);
    contain.step[p]       = wk_contain_step_e'($urandom_range(6));
    contain.reason[p]     = 5'($urandom);
    contain.forced[p]     = 4'($urandom);
    contain.incomplete[p] = 1'($urandom);
    link_up[p]            = 1'($urandom);
    link_rate[p]          = 2'($urandom_range(2));
    link_width[p]         = 2'($urandom_range(2));
    dl_active[p]          = 1'($urandom);
  end
  scrub.ecc_last     = $urandom;
  scrub.upset_status = 8'($urandom);
  scrub.upset_last   = $urandom;
endtask

// strobes expected from one write, none elsewhere
task automatic check_strobes(int p, int offset, bit [31:0] data, bit [3:0] be);
  bit [31:0] written = data & lanes(be);
  wait_cycles(3);
  for (int q = 0; q < NUM_ROOT_PORTS; q++) begin
    bit mine = (q == p);
    check_value($sformatf("port %0d retrain strobes", q), retrain_seen[q],
                mine && offset == 'h070 && written[5]);
    check_value($sformatf("port %0d trigger strobes", q), trigger_seen[q],
                mine && offset == 'h118 && written[0]);
    check_value($sformatf("port %0d release strobes", q), release_seen[q],
                mine && offset == 'h11C && written[0]);
    check_value($sformatf("port %0d log clear strobes", q), log_clear_seen[q],
                mine && offset == 'h120 && written[31]);
    check_value($sformatf("port %0d status clear bits", q), status_clear_seen[q],
                (mine && offset == 'h108) ? written[23:0] & 24'h3F_FF3F : 0);
    check_value($sformatf("port %0d status clear pulses", q), status_clear_pulses[q],
                mine && offset == 'h108 && (written[23:0] & 24'h3F_FF3F) != 0);
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      check_value($sformatf("port %0d counter %0d clears", q, k), count_clear_seen[q][k],
                  mine && offset == 'h134 + 4 * k && be != 0);
    end
  end
  clear_seen();
endtask

task automatic test_reset_values();
  for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
    check_all_port(p);
    check_outputs(p);
  end
  check_host_bridge();
  for (int offset = 0; offset <= LAST_BLK_OFFSET; offset += 4) check_blk(offset);
  check_blk('h100);
  check_blk('hFFFC);
  check_blk_outputs();
  check_value("irq", irq, 0);
endtask

task automatic test_access_types();
  bit [31:0] data;
  bit [ 3:0] be;

  // root port registers under random data and byte enables, strobes included
  for (int round = 0; round < 3; round++) begin
    randomize_stand_ins();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      for (int offset = 0; offset <= LAST_PORT_OFFSET; offset += 4) begin
        data = $urandom;
        be   = 4'($urandom);
        if (round == 0) be = 4'hF;
        cfg_write(0, p + 1, 0, offset, data, be);
        check_strobes(p, offset, data, be);
        check_port(p, offset);
      end
    end
  end

  // device status set by the containment unit, cleared by writing ones
  for (int round = 0; round < 20; round++) begin
    int       p = $urandom_range(NUM_ROOT_PORTS - 1);
    bit [3:0] bits = 4'($urandom);
    @(posedge clk);
    contain.devsta_set[p] <= bits;
    @(posedge clk);
    contain.devsta_set[p] <= '0;
    model.devsta_set(p, bits);
    check_port(p, 'h068);
    data = $urandom;
    cfg_write(0, p + 1, 0, 'h068, data, 4'($urandom));
    check_port(p, 'h068);
  end

  // a device status bit set in the cycle of its clearing write stays set
  for (int round = 0; round < 8; round++) begin
    int       p = $urandom_range(NUM_ROOT_PORTS - 1);
    bit [3:0] bits = 4'($urandom_range(1, 15));
    fork
      cfg_write(0, p + 1, 0, 'h068, {12'd0, 4'hF, 16'd0}, 4'h4);
      begin
        do @(posedge clk); while (!(mmio.req && mmio.ready));
        contain.devsta_set[p] <= bits;
        @(posedge clk);
        contain.devsta_set[p] <= '0;
      end
    join
    model.devsta_set(p, bits);
    check_port(p, 'h068);
  end

  // block registers, with the scrubber log clears
  for (int round = 0; round < 4; round++) begin
    randomize_stand_ins();
    for (int offset = 0; offset <= LAST_BLK_OFFSET; offset += 4) begin
      bit [31:0] written;
      data = $urandom;
      be   = 4'($urandom);
      if (round == 0) be = 4'hF;
      written = data & lanes(be);
      reg_write(offset, data, be);
      wait_cycles(3);
      check_value("ecc_last clears", ecc_last_clear_seen, offset == 'h030 && written[31]);
      check_value("upset_last clears", upset_last_clear_seen, offset == 'h048 && written[31]);
      check_value("upset_status clear bits", upset_status_clear_seen,
                  (offset == 'h040) ? written[7:0] : 0);
      clear_seen();
      check_blk(offset);
    end
    check_blk_outputs();
  end
endtask

// the accesses of cocotbext-pcie's RootComplex.enumerate, one dword at a time
task automatic rc_read(int device, int offset, int length, output bit [31:0] value);
  bit [31:0] data;
  cfg_read(0, device, 0, offset, data);
  value = data >> (8 * (offset % 4));
  if (length < 4) value &= (32'd1 << (8 * length)) - 1;
endtask

task automatic rc_write(int device, int offset, bit [31:0] value, int length);
  bit [3:0] be = 4'(((1 << length) - 1) << (offset % 4));
  cfg_write(0, device, 0, offset, value << (8 * (offset % 4)), be);
endtask

task automatic test_enumeration();
  bit     [31:0] value;
  bit     [31:0] devcap;
  bit     [31:0] control;
  bit     [31:0] message_control;
  int            sec_bus = 1;
  longint        mem_limit = 64'h8000_0000;
  longint        pref_limit = 64'h8000_0000_0000_0000;
  longint        msi_addr = 64'h0000_0004_FEE0_0000;
  int            found = 0;

  for (int device = 1; device < 32; device++) begin
    int capabilities[$];
    int pointer;
    rc_read(device, 'h000, 4, value);
    if (value == 32'hFFFF_FFFF) begin
      if (device <= NUM_ROOT_PORTS) fail($sformatf("root port at device %0d not found", device));
      continue;
    end
    if (device > NUM_ROOT_PORTS || value != 32'h5741_1234) begin
      fail($sformatf("device %0d reads %08h", device, value));
      continue;
    end
    found++;

    rc_read(device, 'h00E, 1, value);
    check_value("header type", value, 8'h01);
    rc_read(device, 'h008, 4, value);
    check_value("class and revision", value, 32'h0604_0001);

    // bars and expansion rom are not implemented
    for (int bar = 0; bar < 2; bar++) begin
      rc_write(device, 'h010 + 4 * bar, 32'hFFFF_FFFF, 4);
      rc_read(device, 'h010 + 4 * bar, 4, value);
      check_value("bar after sizing", value, 0);
    end
    rc_write(device, 'h038, 32'hFFFF_F800, 4);
    rc_read(device, 'h038, 4, value);
    check_value("expansion rom after sizing", value, 0);

    // capability list
    rc_read(device, 'h034, 1, value);
    pointer = value & 'hFC;
    while (pointer > 0 && capabilities.size() < 8) begin
      rc_read(device, pointer, 2, value);
      capabilities.push_back((value[7:0] << 8) | pointer);
      pointer = value[15:8] & 'hFC;
    end
    if (capabilities.size() != 3 || capabilities[0] != 'h0140 || capabilities[1] != 'h0548 ||
          capabilities[2] != 'h1060) begin
      fail($sformatf("device %0d capability list %p", device, capabilities));
    end

    // payload size, read request size and extended tags
    rc_read(device, 'h064, 4, devcap);
    rc_read(device, 'h068, 4, control);
    control = (control & 32'h0000_8E1F) | ((devcap & 7) << 5) | (devcap[5] << 8) | (2 << 12);
    rc_write(device, 'h068, control, 4);

    // bus mastering and msi
    rc_read(device, 'h004, 2, value);
    rc_write(device, 'h004, value | 4, 2);
    rc_read(device, 'h048, 4, message_control);
    check_value("msi 64-bit capable", message_control[23], 1);
    rc_write(device, 'h04C, 32'(msi_addr) & 32'hFFFF_FFFC, 4);
    rc_write(device, 'h050, 32'(msi_addr >> 32), 4);
    rc_write(device, 'h054, device * 32, 4);
    rc_write(device, 'h048,
             (message_control & ~(7 << 20)) | (1 << 16) | (((message_control >> 17) & 7) << 20), 4);

    // bus numbers for the secondary bus, then with the subordinate found there
    rc_write(device, 'h018, {8'd255, 8'(sec_bus), 8'd0}, 3);
    rc_write(device, 'h018, {8'(sec_bus), 8'(sec_bus), 8'd0}, 3);

    // no device below, so each window is left empty (limit below base)
    rc_write(device, 'h01C, {8'h00, 8'h00}, 2);
    rc_write(device, 'h030, 0, 4);
    rc_write(device, 'h020, {16'(((mem_limit - 1) >> 16) & 'hFFF0), 16'((mem_limit >> 16) & 'hFFF0)
             }, 4);
    rc_write(device, 'h024, {
             16'(((pref_limit - 1) >> 16) & 'hFFF0), 16'((pref_limit >> 16) & 'hFFF0)}, 4);
    rc_write(device, 'h028, 32'(pref_limit >> 32), 4);
    rc_write(device, 'h02C, 32'((pref_limit - 1) >> 32), 4);
    sec_bus++;
  end

  check_value("root ports found", found, NUM_ROOT_PORTS);
  for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
    check_all_port(p);
    check_outputs(p);
    check_value("mps after enumeration", out_mps[p], MPS_512);
    check_value("bus master after enumeration", out_bus_master[p], 1);
    check_value("secondary bus", out_sec_bus[p], p + 1);
  end

  // window sizing: implemented bits read back as ones
  for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
    rc_write(p + 1, 'h020, 32'hFFFF_FFFF, 4);
    rc_read(p + 1, 'h020, 4, value);
    check_value("memory window sizing", value, 32'hFFF0_FFF0);
    rc_write(p + 1, 'h024, 32'hFFFF_FFFF, 4);
    rc_read(p + 1, 'h024, 4, value);
    check_value("prefetchable window sizing", value, 32'hFFF1_FFF1);
    rc_write(p + 1, 'h028, 32'hFFFF_FFFF, 4);
    rc_read(p + 1, 'h028, 4, value);
    check_value("prefetchable upper base sizing", value, 32'hFFFF_FFFF);
    rc_write(p + 1, 'h01C, 32'hFFFF_FFFF, 4);
    rc_read(p + 1, 'h01C, 4, value);
    check_value("i/o window sizing", value, 0);
    check_outputs(p);
  end
endtask

task automatic test_datapath_outputs();
  bit [31:0] data;
  int        retrains[NUM_ROOT_PORTS];

  foreach (retrains[p]) retrains[p] = 0;
  for (int round = 0; round < 40; round++) begin
    int p = $urandom_range(NUM_ROOT_PORTS - 1);
    int offsets[] = '{
        'h004,
        'h018,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h03C,
        'h068,
        'h070,
        'h088,
        'h07C,
        'h10C,
        'h110,
        'h114
    };
    int offset = offsets[$urandom_range(offsets.size()-1)];
    data = $urandom;
    if (offset == 'h068 && round % 3 == 0) data[7:5] = 3'($urandom_range(3, 7));
    cfg_write(0, p + 1, 0, offset, data, 4'($urandom));
    wait_cycles(3);
    contain.contained[p] = 1'($urandom);
    link_up[p] = 1'($urandom);
    link_rate[p] = 2'($urandom_range(2));
    link_width[p] = 2'($urandom_range(2));
    dl_active[p] = 1'($urandom);
    #1;
    check_outputs(p);
    check_port(p, 'h068);
    check_port(p, 'h070);
    check_port(p, 'h11C);
  end

  // retrain is a one-cycle pulse per write of one
  clear_seen();
  for (int round = 0; round < 16; round++) begin
    int p = $urandom_range(NUM_ROOT_PORTS - 1);
    data = $urandom;
    cfg_write(0, p + 1, 0, 'h070, data, 4'h1);
    if (data[5]) retrains[p]++;
  end
  wait_cycles(3);
  for (int p = 0; p < NUM_ROOT_PORTS; p++)
    check_value("retrain pulses", retrain_seen[p], retrains[p]);

  // block controls
  for (int round = 0; round < 10; round++) begin
    int offsets[] = '{'h010, 'h014, 'h018, 'h01C, 'h020};
    reg_write(offsets[$urandom_range(offsets.size()-1)], $urandom, 4'($urandom));
    wait_cycles(2);
    check_blk_outputs();
  end
endtask

task automatic test_absent_functions();
  bit [31:0] data;

  // absent devices and functions of bus 0, and other buses
  for (int device = 0; device < 32; device++) begin
    for (int fn = 0; fn < 8; fn++) begin
      bit present = fn == 0 && device <= NUM_ROOT_PORTS;
      if (present) continue;
      cfg_read(0, device, fn, 4 * $urandom_range(1023), data);
      check_value($sformatf("absent 00:%02h.%0d", device, fn), data, 32'hFFFF_FFFF);
      cfg_write(0, device, fn, 4 * $urandom_range('h53), $urandom, 4'hF);
    end
  end
  for (int round = 0; round < 16; round++) begin
    int bus = $urandom_range(1, 255);
    cfg_read(bus, $urandom_range(31), $urandom_range(7), 0, data);
    check_value($sformatf("bus %0d", bus), data, 32'hFFFF_FFFF);
    cfg_write(bus, $urandom_range(1, 8), 0, 'h018, $urandom, 4'hF);
  end

  // writes to absent functions changed nothing
  for (int p = 0; p < NUM_ROOT_PORTS; p++) check_all_port(p);
  check_host_bridge();

  // host bridge registers are read only
  for (int offset = 0; offset < 'h40; offset += 4) cfg_write(0, 0, 0, offset, $urandom, 4'hF);
  check_host_bridge();
endtask

// block counters, scheduler and host events counted as presented
task automatic drive_events(int cycles, bit full);
  for (int n = 0; n < cycles; n++) begin
    bit                          timeslot = full || 1'($urandom);
    bit [     SCHED_GRANT_W-1:0] grants = full ? '1 : SCHED_GRANT_W'($urandom_range(9));
    bit [SCHED_WEIGHT_SUM_W-1:0] weight = full ? '1 : SCHED_WEIGHT_SUM_W'($urandom);
    bit [     SCHED_GRANT_W-1:0] revoked = full ? '1 : SCHED_GRANT_W'($urandom_range(9));
    bit [     SCHED_CLAIM_W-1:0] claims = full ? '1 : SCHED_CLAIM_W'($urandom);
    bit [                   3:0] host = full ? '1 : 4'($urandom);
    bit [      HOST_STALE_W-1:0] stale = full ? '1 : HOST_STALE_W'($urandom_range(4));
    @(posedge clk);
    stat.timeslot         <= timeslot;
    stat.grants           <= grants;
    stat.weight_sum       <= weight;
    stat.revoked          <= revoked;
    stat.claims           <= claims;
    stat.host_discard     <= host[0];
    stat.host_timeout     <= host[1];
    stat.host_write_error <= host[2];
    stat.host_uncorr      <= host[3];
    stat.host_stale       <= stale;
    model.blk_add('h060, timeslot);
    model.blk_add('h064, grants);
    model.blk_add('h068, weight);
    model.blk_add('h06C, revoked);
    model.blk_add('h070, claims);
    model.blk_add('h090, host[0]);
    model.blk_add('h094, host[1]);
    model.blk_add('h098, host[2]);
    model.blk_add('h09C, host[3]);
    model.blk_add('h0B0, stale);
    if (host[2]) model.int_status[19] = 1'b1;
  end
  @(posedge clk);
  stat.timeslot         <= 1'b0;
  stat.grants           <= '0;
  stat.weight_sum       <= '0;
  stat.revoked          <= '0;
  stat.claims           <= '0;
  stat.host_discard     <= 1'b0;
  stat.host_timeout     <= 1'b0;
  stat.host_write_error <= 1'b0;
  stat.host_uncorr      <= 1'b0;
  stat.host_stale       <= '0;
  wait_cycles(4);
endtask

// the scrubber's own counters, followed by the registers
bit [31:0] scrub_value[4];

task automatic step_scrub(bit [31:0] passes, bit [31:0] corrected, bit [31:0] uncorrectable,
                          bit [31:0] upsets);
  int offsets[4] = '{'h024, 'h028, 'h02C, 'h044};
  bit [31:0] next[4] = '{passes, corrected, uncorrectable, upsets};
  for (int k = 0; k < 4; k++) begin
    bit [31:0] increase = next[k] - scrub_value[k];
    model.blk_add(offsets[k], longint'(increase));
    scrub_value[k] = next[k];
  end
  @(posedge clk);
  scrub.passes            <= scrub_value[0];
  scrub.ecc_corrected     <= scrub_value[1];
  scrub.ecc_uncorrectable <= scrub_value[2];
  scrub.upset_count       <= scrub_value[3];
endtask

task automatic check_counters();
  wait_cycles(4);
  foreach (BLK_COUNTER_OFFSETS[i]) check_blk(BLK_COUNTER_OFFSETS[i]);
endtask

task automatic test_counters();
  drive_events(500, 0);
  check_counters();

  // clears, then more events
  foreach (BLK_COUNTER_OFFSETS[i])
    reg_write(BLK_COUNTER_OFFSETS[i], $urandom, 4'($urandom_range(1, 15)));
  check_counters();
  drive_events(300, 0);
  check_counters();

  // a write with no byte enabled clears nothing
  reg_write('h064, 0, 4'h0);
  check_counters();

  // scrubber counters, including a wrap of the source
  foreach (scrub_value[k]) scrub_value[k] = 0;
  for (int n = 0; n < 200; n++) begin
    step_scrub(scrub_value[0] + $urandom_range(1), scrub_value[1] + $urandom_range(3),
               scrub_value[2] + $urandom_range(2), scrub_value[3] + $urandom_range(8));
  end
  check_counters();
  step_scrub(32'hFFFF_FFF0, 32'hFFFF_FF00, 32'hFFFF_FFFE, 32'hFFFF_0000);
  check_counters();
  for (int n = 0; n < 40; n++) begin
    step_scrub(scrub_value[0] + 1, scrub_value[1] + 9, scrub_value[2] + 1, scrub_value[3] + 3);
  end
  check_counters();
  reg_write('h024, 0, 4'hF);
  reg_write('h044, 0, 4'hF);
  for (int n = 0; n < 40; n++) begin
    step_scrub(scrub_value[0] + 1, scrub_value[1] + 1, scrub_value[2], scrub_value[3] + 1);
  end
  check_counters();

  // saturation of an accumulating counter
  reg_write('h068, 0, 4'hF);
  drive_events((1 << 18) + 100, 1);
  check_counters();
  check_value("weight sum saturated", model.blk_read('h068 / 4, 0, 0, 0), 32'hFFFF_FFFF);
endtask

task automatic pulse_cause(int cause);
  @(posedge clk);
  pulse_cause_now(cause);
endtask

// drives the cause from the current clock edge for one cycle
task automatic pulse_cause_now(int cause);
  case (cause) inside
    [0 : 7]: contain.port_error[cause] <= 1'b1;
    [8 : 15]: contain.port_contained[cause-8] <= 1'b1;
    16: contain.host_error <= 1'b1;
    17: scrub.dbe_event <= 1'b1;
    18: scrub.upset_event <= 1'b1;
    default: stat.host_write_error <= 1'b1;
  endcase
  @(posedge clk);
  contain.port_error     <= '0;
  contain.port_contained <= '0;
  contain.host_error     <= 1'b0;
  scrub.dbe_event        <= 1'b0;
  scrub.upset_event      <= 1'b0;
  stat.host_write_error  <= 1'b0;
  model.int_status[cause] = 1'b1;
  if (cause == 19) model.blk_add('h098, 1);
endtask

task automatic check_irq();
  wait_cycles(3);
  check_value("irq", irq, model.irq());
endtask

task automatic test_interrupts();
  for (int cause = 0; cause < 20; cause++) begin
    pulse_cause(cause);
    check_blk('h080);
    check_irq();
    reg_write('h084, 32'd1 << cause, 4'hF);
    check_irq();
    reg_write('h080, 32'd1 << cause, 4'hF);
    check_blk('h080);
    check_irq();
    reg_write('h084, 0, 4'hF);
  end

  // a cause raised in the cycle its clearing write takes effect stays set
  for (int cause = 0; cause < 20; cause++) begin
    pulse_cause(cause);
    fork
      reg_write('h080, 32'd1 << cause, 4'hF);
      begin
        do @(posedge clk); while (!(mmio.req && mmio.ready));
        pulse_cause_now(cause);
      end
    join
    model.int_status[cause] = 1'b1;
    check_blk('h080);
    reg_write('h080, 32'd1 << cause, 4'hF);
    check_blk('h080);
  end

  // several causes, partial clears and enables
  for (int round = 0; round < 30; round++) begin
    repeat ($urandom_range(1, 4)) pulse_cause($urandom_range(19));
    check_blk('h080);
    reg_write('h084, $urandom, 4'($urandom));
    check_irq();
    reg_write('h080, $urandom, 4'($urandom));
    check_blk('h080);
    check_irq();
  end
endtask

// msi requests of the containment sequence
function automatic void expected_msi(int p, output beat_t beats[$]);
  longint address = {model.port_image[p]['h050/4], model.port_image[p]['h04C/4] & 32'hFFFF_FFFC};
  bit [15:0] message = model.port_image[p]['h054/4][15:0];
  bit [15:0] requester = 16'((p + 1) << 3);
  byte bytes[$];
  bit long_address = address[63:32] != 0;
  beats.delete();
  bytes = '{
      long_address ? 8'h60 : 8'h40,
      8'h00,
      8'h00,
      8'h01,
      requester[15:8],
      requester[7:0],
      8'h00,
      8'h0F
  };
  if (long_address) begin
    for (int k = 7; k >= 1; k--) bytes.push_back(8'(address >> (8 * k)));
  end else begin
    for (int k = 3; k >= 1; k--) bytes.push_back(8'(address >> (8 * k)));
  end
  bytes.push_back(address[7:0] & 8'hFC);
  bytes.push_back(message[7:0]);
  bytes.push_back(message[15:8]);
  bytes.push_back(8'h00);
  bytes.push_back(8'h00);
  while (bytes.size() > 0) begin
    beat_t beat;
    beat.data   = '0;
    beat.nbytes = (bytes.size() < 16) ? bytes.size() : 16;
    for (int k = 0; k < beat.nbytes; k++) beat.data[8*k+:8] = bytes.pop_front();
    beat.sop = beats.size() == 0;
    beat.eop = bytes.size() == 0;
    beat.meta = '0;
    beat.meta.dest = PORT_W'(HOST_PORT);
    beat.meta.cls = CLS_P;
    beat.meta.order_id = requester;
    beat.meta.split = MPS_512;
    beats.push_back(beat);
  end
endfunction

task automatic test_msi();
  beat_t expected[$];

  for (int round = 0; round < 40; round++) begin
    int p = $urandom_range(NUM_ROOT_PORTS - 1);
    bit enable = ($urandom_range(3) != 0);
    bit master = ($urandom_range(3) != 0);
    int waited = 0;
    msi_ready_percent = (round % 2) ? 100 : 30;

    cfg_write(0, p + 1, 0, 'h04C, $urandom, 4'hF);
    cfg_write(0, p + 1, 0, 'h050, (round % 3 == 0) ? $urandom : 0, 4'hF);
    cfg_write(0, p + 1, 0, 'h054, $urandom, 4'hF);
    cfg_write(0, p + 1, 0, 'h048, {15'd0, enable, 16'd0}, 4'hF);
    cfg_write(0, p + 1, 0, 'h004, {29'd0, master, 2'd0}, 4'hF);

    msi_beats.delete();
    @(posedge clk);
    contain.msi_req  <= 1'b1;
    contain.msi_port <= PORT_W'(p);
    do begin
      @(posedge clk);
      if (++waited > 200) begin
        fail("msi request not done");
        break;
      end
    end while (!contain.msi_done);
    contain.msi_req <= 1'b0;
    wait_cycles(4);

    if (enable && master) expected_msi(p, expected);
    else expected.delete();
    if (msi_beats.size() != expected.size()) begin
      fail($sformatf("port %0d msi of %0d beats, expected %0d", p, msi_beats.size(), expected.size()
           ));
    end else begin
      foreach (expected[k]) begin
        bit [BEAT_W-1:0] valid_bytes = '0;
        for (int b = 0; b < expected[k].nbytes; b++) valid_bytes[8*b+:8] = 8'hFF;
        if ((msi_beats[k].data & valid_bytes) !== expected[k].data ||
              msi_beats[k].sop != expected[k].sop || msi_beats[k].eop != expected[k].eop ||
              (expected[k].eop && msi_beats[k].nbytes != expected[k].nbytes) ||
              msi_beats[k].meta != expected[k].meta) begin
          fail($sformatf(
               "port %0d msi beat %0d %h sop %0d eop %0d nbytes %0d, expected %h %0d %0d %0d",
               p,
               k,
               msi_beats[k].data,
               msi_beats[k].sop,
               msi_beats[k].eop,
               msi_beats[k].nbytes,
               expected[k].data,
               expected[k].sop,
               expected[k].eop,
               expected[k].nbytes
               ));
        end
      end
    end
  end
endtask

task automatic test_reset_first_cycle();
  bit [31:0] data;

  for (int round = 0; round < 6; round++) begin
    // program something in every port and the block
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      cfg_write(0, p + 1, 0, 'h018, $urandom, 4'hF);
      cfg_write(0, p + 1, 0, 'h020, $urandom, 4'hF);
      cfg_write(0, p + 1, 0, 'h068, $urandom, 4'hF);
      cfg_write(0, p + 1, 0, 'h10C, $urandom, 4'hF);
    end
    reg_write('h010, $urandom, 4'hF);
    reg_write('h084, $urandom, 4'hF);

    // reset with an access in flight, at a varying point
    fork
      begin
        bit [31:0] unused;
        mmio_access(round % 2, round % 3 != 0, 28'h0_0808, $urandom, 4'hF, unused);
      end
      begin
        wait_cycles(1 + round % 3);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    mmio.req <= 1'b0;
    wait_cycles(3);
    if (mmio.ready) fail("ready during reset");
    rst_n <= 1'b1;
    model.reset();
    clear_seen();

    // an access in the first cycle after reset
    mmio.req   <= 1'b1;
    mmio.write <= 1'b0;
    mmio.ecam  <= 1'b1;
    mmio.addr  <= ecam_addr(0, 1 + round, 0, 'h068);
    mmio.be    <= 4'hF;
    @(posedge clk);
    if (!mmio.ready) fail("not ready in the first cycle after reset");
    mmio.req <= 1'b0;
    while (!mmio.rsp_valid) @(posedge clk);
    check_value("first read after reset", mmio.rdata, model.port_read(
                round, 'h068 / 4, state_of(round)));
    for (int p = 0; p < NUM_ROOT_PORTS; p++) check_outputs(p);
    check_blk_outputs();
    check_blk('h084);
    check_port(round, 'h018);
    check_port(round, 'h10C);
  end
endtask
