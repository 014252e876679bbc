package wk_axi_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;

  localparam int CPU_IDS = 1 << AXI_SUB_ID_W;
  localparam int MEM_OWNER = 99;

  // the cpu: requests by task, queued for the channel drivers of wk_cpu_model
  class wk_cpu_ctl;
    // pacing in percent of cycles
    int aw_valid_pct = 100;
    int w_valid_pct = 100;
    int ar_valid_pct = 100;
    int b_ready_pct = 100;
    int r_ready_pct = 100;
    int cfg_id = 0;

    wk_axi_txn aw_q[$];
    wk_axi_txn w_q[$];
    wk_axi_txn ar_q[$];
    wk_axi_txn write_out[CPU_IDS][$];
    wk_axi_txn read_out[CPU_IDS][$];
    int w_beat;
    int serial;
    int accepted_in_reset;

    // enumeration results
    logic [7:0] sec_bus[NUM_ROOT_PORTS];
    logic [7:0] sub_bus[NUM_ROOT_PORTS];
    logic [63:0] mem_base[NUM_ROOT_PORTS];
    logic [63:0] mem_limit[NUM_ROOT_PORTS];
    logic [63:0] pref_base[NUM_ROOT_PORTS];
    logic [63:0] pref_limit[NUM_ROOT_PORTS];
    logic [63:0] ep_bar0[NUM_ROOT_PORTS];
    logic [63:0] ep_bar2[NUM_ROOT_PORTS];
    logic [15:0] ep_device_id[NUM_ROOT_PORTS];
    bit port_found[NUM_ROOT_PORTS];
    bit ep_found[NUM_ROOT_PORTS];
    logic [7:0] cap_ids[NUM_ROOT_PORTS][$];
    logic [7:0] cap_ptrs[NUM_ROOT_PORTS][$];

    function void reset_model();
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      for (int i = 0; i < CPU_IDS; i++) begin
        write_out[i].delete();
        read_out[i].delete();
      end
      w_beat = 0;
    endfunction

    // requests
    function wk_axi_txn start_write(logic [63:0] addr, int len, int size, logic [1:0] burst, int id,
                                    const ref logic [127:0] data[$],
                                    const ref logic [15:0] strb[$]);
      wk_axi_txn txn = new();
      txn.write = 1'b1;
      txn.addr = addr;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.id = id;
      txn.data = data;
      txn.strb = strb;
      txn.t_issue = cycle;
      txn.serial = serial++;
      aw_q.push_back(txn);
      return txn;
    endfunction

    function wk_axi_txn start_read(logic [63:0] addr, int len, int size, logic [1:0] burst, int id);
      wk_axi_txn txn = new();
      txn.write = 1'b0;
      txn.addr = addr;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.id = id;
      txn.t_issue = cycle;
      txn.serial = serial++;
      ar_q.push_back(txn);
      return txn;
    endfunction

    task wait_txn(wk_axi_txn txn);
      while (!txn.done) @(tick);
    endtask

    // incrementing 16-byte bursts for bytes at any address, split at 4 KB and 256 beats
    function void start_write_bytes(logic [63:0] addr, const ref bytes_t bytes, input int id,
                                    ref wk_axi_txn txns[$]);
      int done = 0;
      while (done < bytes.size()) begin
        logic [63:0] start = addr + 64'(done);
        longint unsigned page_end = (start | 64'hFFF) + 1;
        int room = int'(page_end - start);
        int chunk = bytes.size() - done;
        logic [127:0] data[$];
        logic [15:0] strb[$];
        int beats;
        if (chunk > room) chunk = room;
        if (chunk > 4096 - int'(start[3:0])) chunk = 4096 - int'(start[3:0]);
        beats = (int'(start[3:0]) + chunk + 15) / 16;
        for (int beat = 0; beat < beats; beat++) begin
          logic [127:0] word = '0;
          logic [ 15:0] enables = '0;
          for (int k = 0; k < 16; k++) begin
            int index = beat * 16 + k - int'(start[3:0]);
            if (index >= 0 && index < chunk) begin
              word[8*k+:8] = bytes[done+index];
              enables[k]   = 1'b1;
            end
          end
          data.push_back(word);
          strb.push_back(enables);
        end
        txns.push_back(start_write(start, beats - 1, 4, 2'd1, id, data, strb));
        done += chunk;
      end
    endfunction

    task write_bytes(logic [63:0] addr, const ref bytes_t bytes, input int id,
                     output logic [1:0] resp);
      wk_axi_txn txns[$];
      start_write_bytes(addr, bytes, id, txns);
      resp = 2'b00;
      foreach (txns[i]) begin
        wait_txn(txns[i]);
        if (txns[i].resp[0] != 2'b00) resp = txns[i].resp[0];
      end
    endtask

    task read_bytes(logic [63:0] addr, int count, int id, ref bytes_t bytes,
                    output logic [1:0] resp);
      int done = 0;
      bytes.delete();
      resp = 2'b00;
      while (done < count) begin
        logic [63:0] start = addr + 64'(done);
        longint unsigned page_end = (start | 64'hFFF) + 1;
        int chunk = count - done;
        int beats;
        wk_axi_txn txn;
        if (chunk > int'(page_end - start)) chunk = int'(page_end - start);
        beats = (int'(start[3:0]) + chunk + 15) / 16;
        txn   = start_read(start, beats - 1, 4, 2'd1, id);
        wait_txn(txn);
        for (int i = 0; i < chunk; i++) begin
          int lane = int'(start[3:0]) + i;
          bytes.push_back(txn.data[lane/16][8*(lane%16)+:8]);
        end
        foreach (txn.resp[i]) if (txn.resp[i] != 2'b00) resp = txn.resp[i];
        done += chunk;
      end
    endtask

    // single-beat accesses of up to four bytes inside one dword
    task access_read(logic [63:0] addr, int count, output logic [31:0] value,
                     output logic [1:0] resp);
      wk_axi_txn txn;
      int size = count == 1 ? 0 : count == 2 ? 1 : 2;
      logic [63:0] aligned = addr & ~((64'd1 << size) - 1);
      txn = start_read(aligned, 0, size, 2'd1, cfg_id);
      wait_txn(txn);
      value = '0;
      for (int i = 0; i < count; i++) value[8*i+:8] = txn.data[0][8*(int'(addr[3:0])+i)+:8];
      resp = txn.resp[0];
    endtask

    task access_write(logic [63:0] addr, int count, logic [31:0] value, output logic [1:0] resp);
      wk_axi_txn txn;
      logic [127:0] data[$];
      logic [15:0] strb[$];
      logic [127:0] word = '0;
      logic [15:0] enables = '0;
      for (int i = 0; i < count; i++) begin
        word[8*(int'(addr[3:0])+i)+:8] = value[8*i+:8];
        enables[int'(addr[3:0])+i] = 1'b1;
      end
      data.push_back(word);
      strb.push_back(enables);
      txn = start_write({addr[63:2], 2'b00}, 0, 2, 2'd1, cfg_id, data, strb);
      wait_txn(txn);
      resp = txn.resp[0];
    endtask

    function logic [63:0] ecam(logic [7:0] bus, logic [4:0] dev, logic [2:0] fn, int offset);
      return ECAM_BASE + {36'h0, bus, dev, fn, 12'(offset)};
    endfunction

    task cfg_read(logic [7:0] bus, logic [4:0] dev, logic [2:0] fn, int offset, int count,
                  output logic [31:0] value);
      logic [1:0] resp;
      access_read(ecam(bus, dev, fn, offset), count, value, resp);
      if (resp != 2'b00)
        error($sformatf("config read %0d:%0d.%0d %h gave resp %0d", bus, dev, fn, offset, resp));
    endtask

    task cfg_write(logic [7:0] bus, logic [4:0] dev, logic [2:0] fn, int offset, int count,
                   logic [31:0] value, output logic [1:0] resp);
      access_write(ecam(bus, dev, fn, offset), count, value, resp);
    endtask

    task reg_read(int offset, output logic [31:0] value);
      logic [1:0] resp;
      access_read(REG_BASE + 64'(offset), 4, value, resp);
      if (resp != 2'b00) error($sformatf("register read %h gave resp %0d", offset, resp));
    endtask

    task reg_write(int offset, logic [31:0] value);
      logic [1:0] resp;
      access_write(REG_BASE + 64'(offset), 4, value, resp);
      if (resp != 2'b00) error($sformatf("register write %h gave resp %0d", offset, resp));
    endtask

    // root port p is bus 0, device p + 1
    task port_read(int port, int offset, output logic [31:0] value);
      cfg_read(8'h00, 5'(port + 1), 3'd0, offset, 4, value);
    endtask

    task port_write(int port, int offset, logic [31:0] value);
      logic [1:0] resp;
      cfg_write(8'h00, 5'(port + 1), 3'd0, offset, 4, value, resp);
      if (resp != 2'b00)
        error($sformatf("port %0d config write %h gave resp %0d", port, offset, resp));
    endtask

    // the walk of cocotbext-pcie's RootComplex.enumerate over bus 0 and each secondary bus
    logic [63:0] next_mem;
    logic [63:0] next_pref;
    int next_bus;

    function logic [63:0] align_up(logic [63:0] value, logic [63:0] mask);
      return (value + mask) & ~mask;
    endfunction

    task enumerate_function(logic [7:0] bus, logic [4:0] dev, int mps_code, bit bus_master,
                            output bit bridge, output logic [15:0] device_id,
                            inout logic [63:0] mem_next, inout logic [63:0] pref_next);
      logic [31:0] value;
      logic [31:0] header;
      logic [1:0] resp;
      int bar_count;
      int bar;
      int ptr;
      int pcie_cap = 0;

      cfg_read(bus, dev, 3'd0, 'h000, 4, value);
      device_id = value[31:16];
      cfg_read(bus, dev, 3'd0, 'h00E, 1, header);
      cfg_read(bus, dev, 3'd0, 'h008, 4, value);
      bridge = header[6:0] == 7'h01;
      bar_count = bridge ? 2 : 6;
      if (!bridge) cfg_read(bus, dev, 3'd0, 'h02C, 4, value);

      // bars
      bar = 0;
      while (bar < bar_count) begin
        cfg_write(bus, dev, 3'd0, 'h010 + 4 * bar, 4, 32'hFFFF_FFFF, resp);
        cfg_read(bus, dev, 3'd0, 'h010 + 4 * bar, 4, value);
        if (value == 0) begin
          bar++;
          continue;
        end
        if (value[2]) begin
          logic [31:0] upper;
          logic [63:0] mask;
          logic [63:0] addr;
          cfg_write(bus, dev, 3'd0, 'h014 + 4 * bar, 4, 32'hFFFF_FFFF, resp);
          cfg_read(bus, dev, 3'd0, 'h014 + 4 * bar, 4, upper);
          mask = ~{upper, value} | 64'hF;
          if (value[3]) begin
            addr = align_up(pref_next, mask);
            pref_next = addr + mask + 1;
          end else begin
            addr = align_up(mem_next, mask);
            mem_next = addr + mask + 1;
          end
          if (bus != 0 && bar == 2) ep_bar2[int'(bus)-1] = addr;
          cfg_write(bus, dev, 3'd0, 'h010 + 4 * bar, 4, addr[31:0] | {28'h0, value[3:0]}, resp);
          cfg_write(bus, dev, 3'd0, 'h014 + 4 * bar, 4, addr[63:32], resp);
          bar += 2;
        end else begin
          logic [63:0] mask = {32'h0, ~value | 32'hF};
          logic [63:0] addr = align_up(mem_next, mask);
          mem_next = addr + mask + 1;
          if (bus != 0 && bar == 0) ep_bar0[int'(bus)-1] = addr;
          cfg_write(bus, dev, 3'd0, 'h010 + 4 * bar, 4, addr[31:0] | {28'h0, value[3:0]}, resp);
          bar++;
        end
      end

      // expansion rom
      cfg_write(bus, dev, 3'd0, bridge ? 'h038 : 'h030, 4, 32'hFFFF_F800, resp);
      cfg_read(bus, dev, 3'd0, bridge ? 'h038 : 'h030, 4, value);

      // capabilities
      cfg_read(bus, dev, 3'd0, 'h034, 1, value);
      ptr = int'(value[7:0]) & 'hFC;
      while (ptr > 0) begin
        cfg_read(bus, dev, 3'd0, ptr, 2, value);
        if (bus == 0) begin
          cap_ids[int'(dev)-1].push_back(value[7:0]);
          cap_ptrs[int'(dev)-1].push_back(8'(ptr));
        end
        if (value[7:0] == 8'h10) pcie_cap = ptr;
        ptr = int'(value[15:8]) & 'hFC;
      end

      // payload size, read request size and extended tags
      if (pcie_cap != 0) begin
        logic [31:0] dev_cap;
        logic [31:0] dev_ctrl;
        int mps;
        cfg_read(bus, dev, 3'd0, pcie_cap + 4, 4, dev_cap);
        cfg_read(bus, dev, 3'd0, pcie_cap + 8, 4, dev_ctrl);
        mps = mps_code < int'(dev_cap[2:0]) ? mps_code : int'(dev_cap[2:0]);
        dev_ctrl = (dev_ctrl & 32'h0000_8E1F) | 32'(mps << 5) | 32'(dev_cap[5] << 8) | 32'(2 << 12);
        cfg_write(bus, dev, 3'd0, pcie_cap + 8, 4, dev_ctrl, resp);
      end

      if (bus_master) begin
        cfg_read(bus, dev, 3'd0, 'h004, 2, value);
        cfg_write(bus, dev, 3'd0, 'h004, 2, value | 32'h4, resp);
      end
    endtask

    // a full walk probes every device number as cocotbext-pcie does, a short one stops at the
    // devices the bench places (root ports 1 to 8, device 0 behind each)
    task enumerate(int mps_code = 0, bit bus_master = 1'b1, bit full = 1'b1);
      logic [31:0] value;
      logic [ 1:0] resp;
      next_mem  = 64'h8000_0000;
      next_pref = 64'h8000_0000_0000_0000;
      next_bus  = 1;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        port_found[p] = 1'b0;
        ep_found[p]   = 1'b0;
        cap_ids[p].delete();
        cap_ptrs[p].delete();
      end
      if (!full) begin
        enumerate_short(mps_code, bus_master);
        return;
      end
      for (int dev = 1; dev < (full ? 32 : NUM_ROOT_PORTS + 1); dev++) begin
        bit bridge;
        logic [15:0] device_id;
        logic [63:0] window_mem;
        logic [63:0] window_pref;
        int port = dev - 1;
        int sec;
        cfg_read(8'h00, 5'(dev), 3'd0, 'h000, 4, value);
        if (value == 32'hFFFF_FFFF) continue;
        if (port >= NUM_ROOT_PORTS) begin
          error($sformatf("bus 0 device %0d answered %h", dev, value));
          continue;
        end
        port_found[port] = 1'b1;
        enumerate_function(8'h00, 5'(dev), mps_code, bus_master, bridge, device_id, next_mem,
                           next_pref);
        if (!bridge) begin
          error($sformatf("bus 0 device %0d is not a bridge", dev));
          continue;
        end

        // secondary bus, with the subordinate open while it is walked
        sec = next_bus;
        cfg_write(8'h00, 5'(dev), 3'd0, 'h018, 3, {8'h00, 8'hFF, 8'(sec), 8'h00}, resp);
        next_mem = align_up(next_mem, 64'hF_FFFF);
        next_pref = align_up(next_pref, 64'hF_FFFF);
        window_mem = next_mem;
        window_pref = next_pref;
        for (int sub_dev = 0; sub_dev < (full ? 32 : 1); sub_dev++) begin
          cfg_read(8'(sec), 5'(sub_dev), 3'd0, 'h000, 4, value);
          if (value == 32'hFFFF_FFFF) continue;
          if (sub_dev != 0) begin
            error($sformatf("bus %0d device %0d answered %h", sec, sub_dev, value));
            continue;
          end
          ep_found[port] = 1'b1;
          enumerate_function(8'(sec), 5'(sub_dev), mps_code, bus_master, bridge, device_id,
                             next_mem, next_pref);
          ep_device_id[port] = device_id;
        end
        next_mem = align_up(next_mem, 64'hF_FFFF);
        next_pref = align_up(next_pref, 64'hF_FFFF);
        sec_bus[port] = 8'(sec);
        sub_bus[port] = 8'(sec);
        mem_base[port] = window_mem;
        mem_limit[port] = next_mem - 1;
        pref_base[port] = window_pref;
        pref_limit[port] = next_pref - 1;
        next_bus = sec + 1;
        cfg_write(8'h00, 5'(dev), 3'd0, 'h018, 3, {8'h00, 8'(sec), 8'(sec), 8'h00}, resp);

        // windows
        cfg_write(8'h00, 5'(dev), 3'd0, 'h01C, 2, 32'h0, resp);
        cfg_write(8'h00, 5'(dev), 3'd0, 'h030, 4, 32'h0, resp);
        cfg_write(8'h00, 5'(dev), 3'd0, 'h020, 4, {
                  mem_limit[port][31:20], 4'h0, mem_base[port][31:20], 4'h0}, resp);
        cfg_write(8'h00, 5'(dev), 3'd0, 'h024, 4, {
                  pref_limit[port][31:20], 4'h0, pref_base[port][31:20], 4'h0}, resp);
        cfg_write(8'h00, 5'(dev), 3'd0, 'h028, 4, pref_base[port][63:32], resp);
        cfg_write(8'h00, 5'(dev), 3'd0, 'h02C, 4, pref_limit[port][63:32], resp);
      end
    endtask

    // the endpoint behind one root port, with its bars placed from the port's window bases
    int walks_running;

    task walk_endpoint(int port, int mps_code, bit bus_master);
      logic [63:0] mem_next = mem_base[port];
      logic [63:0] pref_next = pref_base[port];
      logic [31:0] value;
      bit bridge;
      logic [15:0] device_id;
      cfg_read(sec_bus[port], 5'd0, 3'd0, 'h000, 4, value);
      if (value != 32'hFFFF_FFFF) begin
        ep_found[port] = 1'b1;
        enumerate_function(sec_bus[port], 5'd0, mps_code, bus_master, bridge, device_id, mem_next,
                           pref_next);
        ep_device_id[port] = device_id;
      end
      mem_limit[port]  = align_up(mem_next, 64'hF_FFFF) - 1;
      pref_limit[port] = align_up(pref_next, 64'hF_FFFF) - 1;
    endtask

    // The short walk places the same bars and windows as the full one, but the endpoints behind
    // ports 1 to 7 are walked side by side, since each configuration access to them is a round
    // trip over a link. The endpoint behind port 0 is walked first to learn the space one takes.
    task enumerate_short(int mps_code, bit bus_master);
      logic [31:0] value;
      logic [ 1:0] resp;
      logic [63:0] mem_step;
      logic [63:0] pref_step;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        bit bridge;
        logic [15:0] device_id;
        cfg_read(8'h00, 5'(p + 1), 3'd0, 'h000, 4, value);
        if (value == 32'hFFFF_FFFF) begin
          error($sformatf("root port %0d not found", p));
          return;
        end
        port_found[p] = 1'b1;
        enumerate_function(8'h00, 5'(p + 1), mps_code, bus_master, bridge, device_id, next_mem,
                           next_pref);
        sec_bus[p] = 8'(next_bus + p);
        sub_bus[p] = sec_bus[p];
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h018, 3, {8'h00, sec_bus[p], sec_bus[p], 8'h00}, resp);
      end
      next_bus += NUM_ROOT_PORTS;

      mem_base[0]  = align_up(next_mem, 64'hF_FFFF);
      pref_base[0] = align_up(next_pref, 64'hF_FFFF);
      walk_endpoint(0, mps_code, bus_master);
      mem_step  = mem_limit[0] + 1 - mem_base[0];
      pref_step = pref_limit[0] + 1 - pref_base[0];
      walks_running = 0;
      for (int p = 1; p < NUM_ROOT_PORTS; p++) begin
        mem_base[p]  = mem_base[0] + 64'(p) * mem_step;
        pref_base[p] = pref_base[0] + 64'(p) * pref_step;
        walks_running++;
        fork
          automatic int port = p;
          begin
            walk_endpoint(port, mps_code, bus_master);
            walks_running--;
          end
        join_none
      end
      while (walks_running != 0) @(tick);
      next_mem  = mem_limit[NUM_ROOT_PORTS-1] + 1;
      next_pref = pref_limit[NUM_ROOT_PORTS-1] + 1;

      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (mem_limit[p] + 1 - mem_base[p] != mem_step ||
            pref_limit[p] + 1 - pref_base[p] != pref_step)
          error($sformatf("the endpoint behind port %0d takes other space than port 0's", p));
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h01C, 2, 32'h0, resp);
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h030, 4, 32'h0, resp);
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h020, 4, {
                  mem_limit[p][31:20], 4'h0, mem_base[p][31:20], 4'h0}, resp);
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h024, 4, {
                  pref_limit[p][31:20], 4'h0, pref_base[p][31:20], 4'h0}, resp);
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h028, 4, pref_base[p][63:32], resp);
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h02C, 4, pref_limit[p][63:32], resp);
      end
    endtask

    // memory space and bus mastering on each port and endpoint, as a driver would set them
    task enable_devices();
      logic [1:0] resp;
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if (!port_found[p]) continue;
        cfg_write(8'h00, 5'(p + 1), 3'd0, 'h004, 2, 32'h0006, resp);
        if (ep_found[p]) cfg_write(sec_bus[p], 5'd0, 3'd0, 'h004, 2, 32'h0006, resp);
      end
    endtask


  endclass

  // host memory behind the axi manager, with its stalls and error ranges
  class wk_mem_ctl;
    int writes_done;
    int reads_done;


    // stalls in percent of cycles a channel is ready, and response delays
    int aw_ready_pct = 100;
    int w_ready_pct = 100;
    int ar_ready_pct = 100;
    int b_valid_pct = 100;
    int r_valid_pct = 100;
    bit hold_ar;
    bit hold_aw;
    bit hold_r;
    int b_delay = 2;
    int r_delay = 4;

    // reorder mode: each burst waits r_delay plus up to r_jitter cycles after its AR, and every
    // R beat goes to a burst drawn from the oldest ready burst of each ID, so bursts of
    // different IDs return out of order with their beats interleaved
    bit reorder;
    int r_jitter;

    // R and AR activity, for load figures
    longint unsigned r_beats;
    longint unsigned first_ar;
    longint unsigned last_r;
    int reads_started[int];
    int ar_ids_max;
    int ar_overlapped;
    int r_id_switches;

    // error responses by address range
    longint unsigned error_low[$];
    longint unsigned error_high[$];
    logic [1:0] error_resp[$];

    byte unsigned store[longint unsigned];

    function byte unsigned peek(longint unsigned addr);
      if (store.exists(addr)) return store[addr];
      return fill_pattern(MEM_OWNER, addr);
    endfunction

    function void poke(longint unsigned addr, byte unsigned value);
      store[addr] = value;
    endfunction

    function void add_error_range(longint unsigned low, longint unsigned high, logic [1:0] resp);
      error_low.push_back(low);
      error_high.push_back(high);
      error_resp.push_back(resp);
    endfunction

    function void clear_error_ranges();
      error_low.delete();
      error_high.delete();
      error_resp.delete();
    endfunction

    function logic [1:0] resp_at(longint unsigned addr);
      foreach (error_low[i])
      if (addr >= error_low[i] && addr <= error_high[i]) return error_resp[i];
      return 2'b00;
    endfunction


  endclass

  wk_cpu_ctl cpu;
  wk_mem_ctl mem;

  function automatic void create_axi_models();
    cpu = new();
    mem = new();
  endfunction

endpackage
