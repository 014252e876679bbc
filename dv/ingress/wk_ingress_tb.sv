module wk_ingress_tb;
  import wk_pkg::*;
  import wk_ingress_model_pkg::*;

  localparam int PORT = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int INIT_HDR[3] = '{ADV_PH, ADV_NPH, ADV_CPLH};
  localparam int INIT_DATA[3] = '{ADV_PD, ADV_NPD, ADV_CPLD};
  localparam int UPDATE_BOUND = 32 + 4;
  localparam int REFRESH_BOUND = 2048 + 4;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string test_name;

  wk_tlp_if rx ();
  wk_tlp_if tlp_out ();
  wk_fc_if fc ();
  wk_credit_ret_if credit_ret ();
  wk_port_cfg_if port_cfg[NUM_ROOT_PORTS] ();
  wk_contain_if contain ();
  wk_err_if err ();
  logic [3:0] intx;
  logic msg_dropped;
  logic fc_init2;

  wk_tl_ingress #(
      .PORT(PORT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx(rx),
      .tlp_out(tlp_out),
      .fc(fc),
      .credit_ret(credit_ret),
      .route(port_cfg),
      .cfg(port_cfg[PORT]),
      .contain(contain),
      .err(err),
      .intx(intx),
      .msg_dropped(msg_dropped),
      .fc_init2(fc_init2)
  );

  // configuration seen by the unit
  route_cfg_t cfg;
  logic hot_reset;
  logic [NUM_ROOT_PORTS-1:0] contained;
  logic [NUM_PORTS-1:0] blocked;

  function automatic wk_mps_e mps_code(int bytes);
    return (bytes == 512) ? MPS_512 : (bytes == 256) ? MPS_256 : MPS_128;
  endfunction

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_cfg
    assign port_cfg[p].mem_base = cfg.mem_base[p];
    assign port_cfg[p].mem_limit = cfg.mem_limit[p];
    assign port_cfg[p].pref_base = cfg.pref_base[p];
    assign port_cfg[p].pref_limit = cfg.pref_limit[p];
    assign port_cfg[p].sec_bus = cfg.sec_bus[p];
    assign port_cfg[p].sub_bus = cfg.sub_bus[p];
    assign port_cfg[p].mem_enable = cfg.mem_enable[p];
    assign port_cfg[p].bus_master = (p == PORT) ? cfg.bus_master : 1'b1;
    assign port_cfg[p].hot_reset = (p == PORT) ? hot_reset : 1'b0;
    assign port_cfg[p].mps = mps_code((p == PORT) ? cfg.mps_bytes : cfg.peer_mps_bytes[p]);
    assign port_cfg[p].rcb_128 = 1'b0;
    assign port_cfg[p].ido_req_en = 1'b0;
    assign port_cfg[p].ido_cpl_en = (p == PORT) ? cfg.ido_cpl_en : 1'b0;
    assign port_cfg[p].link_disable = 1'b0;
    assign port_cfg[p].retrain = 1'b0;
    assign port_cfg[p].err_mask = '0;
    assign port_cfg[p].err_contain_en = '0;
    assign port_cfg[p].link_up = 1'b1;
    assign port_cfg[p].dl_active = 1'b1;
    assign port_cfg[p].rate = RATE_GEN3;
    assign port_cfg[p].width = WIDTH_X4;
    assign port_cfg[p].training = 1'b0;
  end

  assign contain.contained = contained;
  assign contain.blocked = blocked;
  assign contain.flush_valid = 1'b0;
  assign contain.flush_port = '0;
  assign contain.reasm_valid = 1'b0;
  assign contain.reasm_port = '0;
  assign contain.tags_valid = 1'b0;
  assign contain.tags_port = '0;

  assign fc.lim_valid = '0;
  assign fc.lim_hdr_inf = '0;
  assign fc.lim_data_inf = '0;
  assign fc.lim_hdr = '0;
  assign fc.lim_data = '0;
  assign tlp_out.ready = 1'b1;

  `include "wk_tl_ingress_chk_bind.svh"

  // clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // model state
  outcome_t expected_out[$];
  outcome_t expected_events[$];
  int room_hdr[3];
  int room_data[3];
  int alloc_hdr[3];
  int alloc_data[3];
  bit [3:0] intx_model;
  int dropped_model;
  int dropped_seen;
  int sent;
  int committed;
  int gap_percent;
  // the next tlp starts in the cycle after an end beat, as the data link layer may send it
  bit back_to_back;

  task automatic model_reset();
    for (int c = 0; c < 3; c++) begin
      room_hdr[c]   = INIT_HDR[c];
      room_data[c]  = INIT_DATA[c];
      alloc_hdr[c]  = INIT_HDR[c];
      alloc_data[c] = INIT_DATA[c];
    end
    intx_model = '0;
    dropped_model = 0;
    dropped_seen = 0;
    expected_out.delete();
    expected_events.delete();
  endtask

  // store side: credits come back a while after a tlp was committed
  typedef struct {
    int due;
    int cls;
    int hdr;
    int data;
  } credit_return_t;

  credit_return_t returns[$];
  bit returns_enabled;
  int return_delay_max;

  task automatic schedule_return(int cls, int hdr, int data);
    credit_return_t r;
    r.due  = cycle + $urandom_range(return_delay_max);
    r.cls  = cls;
    r.hdr  = hdr;
    r.data = data;
    returns.push_back(r);
  endtask

  initial begin
    credit_ret.valid = 1'b0;
    credit_ret.cls   = CLS_P;
    credit_ret.hdr   = '0;
    credit_ret.data  = '0;
  end

  initial
    forever begin
      @(negedge clk);
      credit_ret.valid = 1'b0;
      if (rst_n && returns_enabled && !dut.port_off) begin
        int pick;
        pick = -1;
        foreach (returns[i]) begin
          if (returns[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0) begin
          credit_return_t r;
          r = returns[pick];
          returns.delete(pick);
          // a second due return of the same class is folded into this one
          foreach (returns[i]) begin
            if (returns[i].due <= cycle && returns[i].cls == r.cls && $urandom_range(1) == 1) begin
              r.hdr += returns[i].hdr;
              r.data += returns[i].data;
              returns.delete(i);
              break;
            end
          end
          credit_ret.valid = 1'b1;
          credit_ret.cls   = wk_class_e'(r.cls);
          credit_ret.hdr   = HDR_CREDIT_W'(r.hdr);
          credit_ret.data  = DATA_CREDIT_W'(r.data);
          room_hdr[r.cls] += r.hdr;
          room_data[r.cls] += r.data;
          alloc_hdr[r.cls] += r.hdr;
          alloc_data[r.cls] += r.data;
        end
      end
    end

  // receive stream driver
  initial begin
    rx.valid = 1'b0;
    rx.data = '0;
    rx.sop = 1'b0;
    rx.eop = 1'b0;
    rx.nbytes = '0;
    rx.good = 1'b0;
    rx.nullify = 1'b0;
    rx.meta = '0;
  end

  // tests queue their tlps, one process sends them in order
  typedef struct {
    tlp_bytes_t bytes;
    bit         good;
    bit         gated;
  } stimulus_t;

  stimulus_t stimulus[$];
  bit sender_busy;

  task automatic drive(tlp_bytes_t b, bit good);
    int beats;
    beats = (b.size() + 15) / 16;
    for (int i = 0; i < beats; i++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        @(negedge clk);
        rx.valid = 1'b0;
      end
      @(negedge clk);
      rx.valid = 1'b1;
      rx.sop   = i == 0;
      rx.eop   = i == beats - 1;
      rx.good  = (i == beats - 1) ? good : 1'b0;
      rx.data  = '0;
      for (int k = 0; k < 16 && 16 * i + k < b.size(); k++) rx.data[8*k+:8] = b[16*i+k];
      rx.nbytes = (i == beats - 1) ? NBYTES_W'(b.size() - 16 * i) : NBYTES_W'(16);
    end
    if (!(back_to_back && stimulus.size() != 0)) idle();
  endtask

  // starts in the cycle right after an end beat
  int   adjacent_starts;
  logic last_was_end;

  always @(posedge clk) begin
    if (rx.valid && rx.sop && last_was_end) adjacent_starts++;
    last_was_end <= rx.valid && rx.eop;
  end

  task automatic idle();
    @(negedge clk);
    rx.valid = 1'b0;
    rx.sop   = 1'b0;
    rx.eop   = 1'b0;
  endtask

  int predicted_malformed = 0;

  // predict, then send
  task automatic send(tlp_bytes_t b, bit good = 1'b1);
    outcome_t o;
    o = predict(b, good, PORT, cfg, room_hdr, room_data);
    if (o.out != OUT_NONE) expected_out.push_back(o);
    if (o.event_bit != EV_NONE) expected_events.push_back(o);
    if (o.event_bit == EV_MALFORMED) predicted_malformed++;
    if (o.intx_assert >= 0) intx_model[o.intx_assert] = 1'b1;
    if (o.intx_deassert >= 0) intx_model[o.intx_deassert] = 1'b0;
    if (o.dropped) dropped_model++;
    if (o.settle) begin
      room_hdr[o.settle_cls] -= o.take_hdr;
      room_data[o.settle_cls] -= o.take_data;
      alloc_hdr[o.settle_cls] += o.free_hdr;
      alloc_data[o.settle_cls] += o.free_data;
    end
    sent++;
    drive(b, good);
  endtask

  function automatic int need_data_of(tlp_bytes_t b);
    int length;
    if (!b[0][6]) return 0;
    length = int'({b[2][1:0], b[3]});
    if (length == 0) length = 1024;
    return (length + 3) / 4;
  endfunction

  // a well-behaved partner waits for credits before it sends
  task automatic send_within_credits(tlp_bytes_t b, bit good = 1'b1);
    int cls;
    int need;
    kind_e kind;
    kind = kind_of(b[0][7:5], b[0][4:0]);
    cls  = class_of(kind);
    // a tlp larger than the whole advertisement is sent anyway and must overflow
    need = need_data_of(b);
    if (kind != KIND_BAD && need <= INIT_DATA[cls] &&
        (room_hdr[cls] < 1 || room_data[cls] < need)) begin
      if (rx.valid) idle();
      while (room_hdr[cls] < 1 || room_data[cls] < need) @(negedge clk);
    end
    send(b, good);
  endtask

  task automatic post(tlp_bytes_t b, bit good = 1'b1);
    stimulus.push_back('{b, good, 1'b1});
  endtask

  task automatic post_ungated(tlp_bytes_t b, bit good = 1'b1);
    stimulus.push_back('{b, good, 1'b0});
  endtask

  initial begin
    sender_busy = 1'b0;
    forever begin
      stimulus_t next;
      wait (stimulus.size() != 0);
      sender_busy = 1'b1;
      next = stimulus.pop_front();
      if (next.gated) send_within_credits(next.bytes, next.good);
      else send(next.bytes, next.good);
      sender_busy = 1'b0;
    end
  end

  // store stream monitor
  tlp_bytes_t out_bytes;
  bit out_open;

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        out_bytes.delete();
        out_open = 1'b0;
      end else if (tlp_out.valid) begin
        int count;
        if (tlp_out.sop) out_bytes.delete();
        count = tlp_out.eop ? int'(tlp_out.nbytes) : 16;
        for (int k = 0; k < count; k++) out_bytes.push_back(tlp_out.data[8*k+:8]);
        if (tlp_out.eop) check_out(out_bytes, tlp_out.good, tlp_out.meta);
      end
    end

  function automatic string show(tlp_bytes_t b);
    string s;
    s = "";
    for (int i = 0; i < b.size() && i < 16; i++) s = {s, $sformatf("%02x", b[i])};
    return s;
  endfunction

  task automatic check_out(tlp_bytes_t b, logic good, wk_tlp_meta_t meta);
    outcome_t o;
    if (expected_out.size() == 0) begin
      fail($sformatf("unexpected tlp toward the store good=%0b %s", good, show(b)));
      return;
    end
    o = expected_out.pop_front();
    if (o.out == OUT_REJECT) begin
      if (good) fail($sformatf("tlp committed that must be rejected %s", show(b)));
      // a tlp cut by the port going off ends with a filler beat
      if (o.closing) begin
        for (int i = 0; i < 16 && b.size() != 0; i++) void'(b.pop_back());
      end
      if (b.size() > o.bytes.size()) begin
        fail($sformatf("rejected tlp has %0d bytes, more than %0d", b.size(), o.bytes.size()));
      end
      for (int i = 0; i < b.size() && i < o.bytes.size(); i++) begin
        if (b[i] != o.bytes[i]) begin
          fail($sformatf("rejected tlp byte %0d is %02x, expected %02x", i, b[i], o.bytes[i]));
          break;
        end
      end
      return;
    end
    if (!good) begin
      fail($sformatf("tlp rejected that must be committed, expected %s", show(o.bytes)));
      return;
    end
    if (b != o.bytes) begin
      fail($sformatf(
           "committed tlp %s (%0d bytes), expected %s (%0d bytes)",
           show(
               b
           ),
           b.size(),
           show(
               o.bytes
           ),
           o.bytes.size()
           ));
    end
    if (int'(meta.dest) != o.dest || int'(meta.cls) != o.cls || meta.ro != o.ro ||
        meta.ido != o.ido || meta.relaxed_cpl != o.relaxed || meta.order_id != o.order_id ||
        meta.poisoned != o.poisoned) begin
      fail($sformatf(
           "meta dest %0d cls %0d ro %0b ido %0b relaxed %0b id %04x poisoned %0b, expected %0d %0d %0b %0b %0b %04x %0b for %s",
           meta.dest,
           meta.cls,
           meta.ro,
           meta.ido,
           meta.relaxed_cpl,
           meta.order_id,
           meta.poisoned,
           o.dest,
           o.cls,
           o.ro,
           o.ido,
           o.relaxed,
           o.order_id,
           o.poisoned,
           show(
               o.bytes
           )
           ));
    end
    committed++;
    // the store returns a ur completion's credit as non-posted
    if (o.out == OUT_UR) schedule_return(CLASS_NP, 1, 0);
    else schedule_return(o.cls, 1, need_data_of(o.bytes));
  endtask

  // error event and dropped message monitor
  initial
    forever begin
      @(negedge clk);
      if (rst_n && msg_dropped) dropped_seen++;
      if (rst_n && err.event_pulse != '0) begin
        outcome_t o;
        if (expected_events.size() == 0) begin
          fail($sformatf("unexpected error event %b hdr %032x", err.event_pulse, err.hdr));
        end else begin
          o = expected_events.pop_front();
          if (err.event_pulse != (NUM_ERR'(1) << o.event_bit) || err.hdr_valid != o.event_with_hdr ||
            (o.event_with_hdr && err.hdr != o.event_hdr)) begin
            fail($sformatf(
                 "error event %b hdr %0b %032x, expected bit %0d hdr %0b %032x",
                 err.event_pulse,
                 err.hdr_valid,
                 err.hdr,
                 o.event_bit,
                 o.event_with_hdr,
                 o.event_hdr
                 ));
          end
        end
      end
    end

  // update requests follow freed credits within a bound, and come back regularly
  int update_wait[3];
  int refresh_wait[3];
  logic [NUM_CLASSES-1:0][HDR_CREDIT_W-1:0] adv_hdr_seen;
  logic [NUM_CLASSES-1:0][DATA_CREDIT_W-1:0] adv_data_seen;

  initial
    forever begin
      @(negedge clk);
      if (!rst_n || dut.port_off || !fc.init_done) begin
        for (int c = 0; c < 3; c++) begin
          update_wait[c]  = -1;
          refresh_wait[c] = 0;
        end
        adv_hdr_seen  = fc.adv_hdr;
        adv_data_seen = fc.adv_data;
      end else begin
        for (int c = 0; c < 3; c++) begin
          if (fc.adv_hdr[c] != adv_hdr_seen[c] || fc.adv_data[c] != adv_data_seen[c]) begin
            if (update_wait[c] < 0) update_wait[c] = 0;
          end
          if (fc.adv_update[c]) begin
            update_wait[c]  = -1;
            refresh_wait[c] = 0;
          end
          if (update_wait[c] >= 0) begin
            update_wait[c]++;
            if (update_wait[c] > UPDATE_BOUND) begin
              fail($sformatf("no update request for class %0d within %0d cycles", c, UPDATE_BOUND));
              update_wait[c] = -1;
            end
          end
          refresh_wait[c]++;
          if (refresh_wait[c] > REFRESH_BOUND) begin
            fail($sformatf("class %0d not advertised again within %0d cycles", c, REFRESH_BOUND));
            refresh_wait[c] = 0;
          end
        end
        adv_hdr_seen  = fc.adv_hdr;
        adv_data_seen = fc.adv_data;
      end
    end

  // wait until every expected outcome has been seen
  task automatic drain(int limit = 2000);
    int waited;
    waited = 0;
    while (stimulus.size() != 0 || sender_busy) @(negedge clk);
    repeat (8) @(negedge clk);
    while ((expected_out.size() != 0 || expected_events.size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (expected_out.size() != 0) begin
      fail($sformatf(
           "%0d tlps never reached the store, first %s",
           expected_out.size(),
           show(
               expected_out[0].bytes
           )
           ));
      expected_out.delete();
    end
    if (expected_events.size() != 0) begin
      fail($sformatf(
           "%0d error events missing, first bit %0d",
           expected_events.size(),
           expected_events[0].event_bit
           ));
      expected_events.delete();
    end
    if (intx !== intx_model) fail($sformatf("intx %b, expected %b", intx, intx_model));
    if (dropped_seen != dropped_model) begin
      fail($sformatf("%0d messages dropped quietly, expected %0d", dropped_seen, dropped_model));
      dropped_seen = dropped_model;
    end
  endtask

  // every credit back, the advertisement must equal the model's
  task automatic settle_credits();
    returns_enabled = 1'b1;
    drain();
    while (returns.size() != 0) @(negedge clk);
    repeat (UPDATE_BOUND + 4) @(negedge clk);
    for (int c = 0; c < 3; c++) begin
      if (int'(fc.adv_hdr[c]) != alloc_hdr[c] % 256 || int'(fc.adv_data[c]) != alloc_data[c] % 4096) begin
        fail($sformatf(
             "class %0d advertises %0d/%0d, expected %0d/%0d",
             c,
             fc.adv_hdr[c],
             fc.adv_data[c],
             alloc_hdr[c] % 256,
             alloc_data[c] % 4096
             ));
      end
      if (room_hdr[c] != INIT_HDR[c] || room_data[c] != INIT_DATA[c]) begin
        fail($sformatf(
             "class %0d model room %0d/%0d after all returns", c, room_hdr[c], room_data[c]));
      end
      if (int'(dut.u_credit.room_hdr_q[c]) != INIT_HDR[c] ||
          int'(dut.u_credit.room_data_q[c]) != INIT_DATA[c]) begin
        fail($sformatf(
             "class %0d ledger room %0d/%0d after all returns",
             c,
             dut.u_credit.room_hdr_q[c],
             dut.u_credit.room_data_q[c]
             ));
      end
    end
  endtask

  // address plan: port p has a 16 MB memory window at 0x8000_0000 + p * 16 MB, a 4 GB
  // prefetchable window at 0x40_0000_0000 + p * 4 GB and buses 16p+16 to 16p+31
  function automatic bit [63:0] mem_window_base(int p);
    return 64'h8000_0000 + 64'(p) * 64'h0100_0000;
  endfunction

  function automatic bit [63:0] pref_window_base(int p);
    return 64'h40_0000_0000 + 64'(p) * 64'h1_0000_0000;
  endfunction

  task automatic default_config();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      cfg.mem_base[p] = 12'(mem_window_base(p) >> 20);
      cfg.mem_limit[p] = 12'((mem_window_base(p) + 64'h00ff_ffff) >> 20);
      cfg.pref_base[p] = 44'(pref_window_base(p) >> 20);
      cfg.pref_limit[p] = 44'((pref_window_base(p) + 64'hffff_ffff) >> 20);
      cfg.sec_bus[p] = 8'(16 * p + 16);
      cfg.sub_bus[p] = 8'(16 * p + 31);
      cfg.mem_enable[p] = 1'b1;
    end
    cfg.bus_master = 1'b1;
    cfg.ido_cpl_en = 1'b0;
    cfg.mps_bytes  = 512;
    for (int p = 0; p < NUM_ROOT_PORTS; p++) cfg.peer_mps_bytes[p] = 512;
  endtask

  int mps_list[] = '{128, 256, 512};

  function automatic bit coin();
    return $urandom_range(1) == 1;
  endfunction

  // tlp constructors
  function automatic tlp_desc_t request(bit [63:0] address, int dwords, bit write);
    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = blank();
    d.fmt = {1'b0, write, address[63:32] != 0};
    d.kind = 5'h00;
    d.length = 10'(dwords);
    d.address = address;
    d.requester_id = 16'($urandom);
    d.tag = 8'($urandom);
    d.first_be = 4'hf;
    d.last_be = (dwords > 1) ? 4'hf : 4'h0;
    d.attr = 3'($urandom);
    return d;
  endfunction

  function automatic tlp_bytes_t mwr(bit [63:0] address, int dwords);
    /*verilator no_inline_task*/
    return build(request(address, dwords, 1'b1));
  endfunction

  function automatic tlp_bytes_t mrd(bit [63:0] address, int dwords);
    /*verilator no_inline_task*/
    return build(request(address, dwords, 1'b0));
  endfunction

  function automatic tlp_desc_t completion(bit [7:0] bus, int dwords, bit [2:0] status);
    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = blank();
    d.fmt = (dwords > 0) ? 3'd2 : 3'd0;
    d.kind = 5'h0a;
    d.length = 10'(dwords);
    d.completer_id = 16'($urandom);
    // the host bridge is 00:00.0
    d.requester_id = (bus == 8'h00) ? 16'h0000 : {bus, 8'($urandom)};
    d.tag = 8'($urandom);
    d.status = status;
    d.byte_count = 12'(4 * dwords);
    d.lower_address = 7'($urandom);
    d.attr = 3'($urandom);
    return d;
  endfunction

  function automatic tlp_bytes_t cpl(bit [7:0] bus, int dwords, bit [2:0] status = 3'd0);
    /*verilator no_inline_task*/
    return build(completion(bus, dwords, status));
  endfunction

  function automatic tlp_desc_t message(bit [2:0] route, bit [7:0] code, int dwords);
    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = blank();
    d.fmt = (dwords > 0) ? 3'd3 : 3'd1;
    d.kind = {2'b10, route};
    d.length = 10'(dwords);
    d.msg_code = code;
    d.requester_id = 16'($urandom);
    d.tag = 8'($urandom);
    return d;
  endfunction

  function automatic tlp_bytes_t msg(bit [2:0] route, bit [7:0] code, int dwords = 0,
                                     bit [7:0] bus = 8'h00);
    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = message(route, code, dwords);
    d.target_id = {bus, 8'($urandom)};
    return build(d);
  endfunction

  function automatic tlp_bytes_t msg_at(bit [7:0] code, bit [63:0] address, int dwords = 0);
    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = message(3'b001, code, dwords);
    d.address = address;
    return build(d);
  endfunction

  function automatic tlp_desc_t other_request(bit [2:0] fmt, bit [4:0] kind, int dwords);
    /*verilator no_inline_task*/
    tlp_desc_t d;
    d = blank();
    d.fmt = fmt;
    d.kind = kind;
    d.length = 10'(dwords);
    d.requester_id = 16'($urandom);
    d.tag = 8'($urandom);
    d.address = fmt[0] ? {32'h0000_0012, 32'($urandom) & 32'hffff_ffc0} :
        64'($urandom) & 64'hffff_ffc0;
    d.target_id = 16'($urandom);
    d.register_number = 10'($urandom);
    d.attr = 3'($urandom);
    return d;
  endfunction

  function automatic int pick_port();
    return $urandom_range(NUM_ROOT_PORTS - 1);
  endfunction

  // memory routing through windows
  task automatic test_route_window();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      bit [63:0] mem_lo;
      bit [63:0] mem_hi;
      bit [63:0] pref_lo;
      bit [63:0] pref_hi;
      mem_lo  = mem_window_base(p);
      mem_hi  = mem_lo + 64'h00ff_fffc;
      pref_lo = pref_window_base(p);
      pref_hi = pref_lo + 64'hffff_fffc;
      begin
        post(mwr(mem_lo, $urandom_range(1, 16)));
        post(mwr(mem_lo - 4, 1));
        post(mwr(mem_hi, 1));
        post(mwr(mem_hi + 4, 1));
        post(mwr(mem_lo + (64'($urandom) & 64'h00ff_f000), $urandom_range(1, 128)));
        post(mrd(mem_lo, $urandom_range(1, 1024)));
        post(mrd(mem_hi, 1));
        post(mwr(pref_lo, $urandom_range(1, 128)));
        post(mwr(pref_lo - 4, 1));
        post(mwr(pref_hi, 1));
        post(mwr(pref_hi + 4, 1));
        post(mrd(pref_lo + (64'($urandom) & 64'h0fff_f000), $urandom_range(1, 1024)));
        // each chunk of the 44-bit compare on its own
        for (int k = 0; k < 4; k++) begin
          post(mwr(pref_lo ^ (64'h1 << (20 + 11 * k)), 1));
          post(mwr(pref_hi ^ (64'h1 << (20 + 11 * k)), 1));
        end
        // a 4 dword header below 4 GB still routes by the memory window
        begin
          tlp_desc_t d;
          d = request(mem_lo + 64'h100, 2, 1'b1);
          d.fmt = 3'd3;
          post(build(d));
          d.address = {32'h0000_0001, d.address[31:0]};
          post(build(d));
        end
      end
    end

    // digest carried through
    begin
      tlp_desc_t d;
      d = request(mem_window_base(1) + 64'h40, 8, 1'b1);
      d.td = 1'b1;
      post(build(d));
      d = request(pref_window_base(6) + 64'h40, 0, 1'b0);
      d.td = 1'b1;
      post(build(d));
    end
    drain();

    // memory space disabled at a peer
    cfg.mem_enable[2] = 1'b0;
    repeat (4) @(negedge clk);
    post(mwr(mem_window_base(2), 4));
    post(mrd(pref_window_base(2) + 64'h1000, 4));
    drain();
    cfg.mem_enable[2] = 1'b1;

    // overlapping windows resolve to the lowest port, the own window wins over a peer
    cfg.pref_base[6]  = cfg.pref_base[1];
    cfg.pref_limit[6] = cfg.pref_limit[1];
    cfg.mem_base[3]   = cfg.mem_base[PORT];
    cfg.mem_limit[3]  = cfg.mem_limit[PORT];
    repeat (4) @(negedge clk);
    post(mwr(pref_window_base(1) + 64'h2000, 4));
    post(mrd(pref_window_base(1) + 64'h2000, 4));
    post(mwr(mem_window_base(PORT) + 64'h2000, 4));
    drain();

    // the own window claims nothing with its memory space disabled
    cfg.mem_enable[PORT] = 1'b0;
    repeat (4) @(negedge clk);
    post(mwr(mem_window_base(PORT) + 64'h100, 4));
    post(mrd(pref_window_base(PORT) + 64'h100, 4));
    drain();
    cfg.mem_enable[PORT] = 1'b1;
    repeat (4) @(negedge clk);

    // address-routed messages follow the windows and terminate when no peer claims them
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      post(msg_at(8'h7f, pref_window_base(p) + 64'h40));
      post(msg_at(8'h7e, mem_window_base(p) + 64'h40, 2));
    end
    post(msg_at(8'h7f, 64'h1000));
    post(msg_at(8'h7e, 64'h1000));
    post(msg_at(8'h20, 64'h2000));
    drain();

    // an empty window, base above limit
    default_config();
    cfg.mem_base[0]   = 12'hfff;
    cfg.mem_limit[0]  = 12'h000;
    cfg.pref_base[0]  = '1;
    cfg.pref_limit[0] = '0;
    repeat (4) @(negedge clk);
    post(mwr(mem_window_base(0), 1));
    post(mwr(pref_window_base(0), 1));
    drain();

    // bus master enable clear turns memory requests away, completions still pass
    default_config();
    cfg.bus_master = 1'b0;
    repeat (4) @(negedge clk);
    post(mwr(mem_window_base(1), 4));
    post(mrd(mem_window_base(1), 4));
    post(mwr(64'h1000, 4));
    post(cpl(8'h00, 2));
    post(cpl(cfg.sec_bus[0], 2));
    post(msg(3'b100, 8'h20));
    post(msg(3'b100, 8'h24));
    drain();
    cfg.bus_master = 1'b1;
    repeat (4) @(negedge clk);

    // anything else goes to the host
    for (int i = 0; i < 40; i++) begin
      bit [63:0] address;
      address = {32'($urandom_range(1)) * 32'($urandom), 32'($urandom) & 32'h7fff_f000};
      post(coin() ? mwr(address, $urandom_range(1, 64)) : mrd(address, $urandom_range(1, 1024)));
    end
  endtask

  // completions and id-routed messages by bus number
  task automatic test_route_id();
    for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
      post(cpl(cfg.sec_bus[p], $urandom_range(0, 16)));
      post(cpl(cfg.sub_bus[p], $urandom_range(1, 128)));
      post(cpl(8'($urandom_range(cfg.sec_bus[p], cfg.sub_bus[p])), 0));
      post(msg(3'b010, 8'h7e, 0, cfg.sec_bus[p]));
      post(msg(3'b010, 8'h7f, $urandom_range(1, 8), cfg.sub_bus[p]));
    end
    post(cpl(8'h00, 1));
    post(cpl(8'h00, 0));
    post(cpl(8'h00, 0, 3'd1));
    post(cpl(8'h00, 0, 3'd4));
    post(cpl(8'h0f, 2));
    post(cpl(8'd250, 2));
    post(msg(3'b010, 8'h7e, 0, 8'h00));
    post(msg(3'b010, 8'h7e, 2, 8'h0f));
    post(msg(3'b010, 8'h7e, 2, 8'd250));
    begin
      tlp_desc_t d;
      d = completion(cfg.sec_bus[2], 1, 3'd0);
      d.kind = 5'h0b;
      post(build(d));
      d = completion(8'h00, 0, 3'd0);
      d.kind = 5'h0b;
      post(build(d));
    end
    drain();

    // a completion for 00:01.0 is not the host's, and an id-routed message nobody claims ends here
    begin
      tlp_desc_t d;
      d = completion(8'h00, 1, 3'd0);
      d.requester_id = 16'h0008;
      post(build(d));
      d = completion(8'h00, 0, 3'd0);
      d.requester_id = 16'h0001;
      post(build(d));
    end
    post(msg(3'b010, 8'h7f, 0, 8'h00));
    post(msg(3'b010, 8'h7f, 0, cfg.sec_bus[PORT]));
    post(msg(3'b010, 8'h20, 0, 8'd250));
    post(msg(3'b010, 8'h24, 0, 8'd250));
    drain();

    // a port with secondary bus 0 claims no bus
    cfg.sec_bus[0] = 8'h00;
    repeat (4) @(negedge clk);
    post(cpl(8'h05, 2));
    post(cpl(cfg.sub_bus[0], 2));
    post(msg(3'b010, 8'h7e, 0, 8'h05));
    drain();
    default_config();

    // overlapping ranges resolve to the lowest port, also when the lowest is this one
    cfg.sec_bus[7] = cfg.sec_bus[4];
    cfg.sub_bus[7] = cfg.sub_bus[4];
    repeat (4) @(negedge clk);
    post(cpl(cfg.sec_bus[4] + 8'd3, 4));
    post(msg(3'b010, 8'h7e, 0, cfg.sec_bus[4]));
    drain();
    cfg.sec_bus[6] = cfg.sec_bus[PORT];
    cfg.sub_bus[6] = cfg.sub_bus[PORT];
    repeat (4) @(negedge clk);
    post(cpl(cfg.sec_bus[PORT], 4));
    post(msg(3'b010, 8'h7f, 0, cfg.sec_bus[PORT]));
    drain();
    cfg.sec_bus[2] = cfg.sec_bus[PORT];
    cfg.sub_bus[2] = cfg.sub_bus[PORT];
    repeat (4) @(negedge clk);
    post(cpl(cfg.sec_bus[PORT], 4));
    drain();
    default_config();
    repeat (4) @(negedge clk);

    for (int i = 0; i < 60; i++) begin
      bit [7:0] bus;
      bus = 8'($urandom);
      case ($urandom_range(
          2
      ))
        0: post(cpl(bus, $urandom_range(0, 128), 3'($urandom_range(1) * 4)));
        1: post(msg(3'b010, 8'h7e, $urandom_range(0, 4), bus));
        default: post(cpl(8'h00, $urandom_range(0, 32)));
      endcase
    end
  endtask

  // malformed tlps
  task automatic test_malformed();
    int malformed_before;
    bit [2:0] bad_fmt[] = '{
        3'd1,
        3'd3,
        3'd4,
        3'd5,
        3'd6,
        3'd7,
        3'd0,
        3'd1,
        3'd0,
        3'd2,
        3'd0,
        3'd1,
        3'd2,
        3'd0,
        3'd3
    };
    bit [4:0] bad_kind[] = '{
        5'h02,
        5'h04,
        5'h00,
        5'h00,
        5'h0a,
        5'h00,
        5'h10,
        5'h0a,
        5'h0c,
        5'h01,
        5'h03,
        5'h16,
        5'h08,
        5'h1f,
        5'h17
    };
    foreach (bad_fmt[i]) begin
      tlp_desc_t d;
      d = other_request(bad_fmt[i], bad_kind[i], 1);
      post(build(d));
    end

    // traffic class other than zero
    for (int tc = 1; tc < 8; tc++) begin
      tlp_desc_t d;
      d = request(mem_window_base(tc % 8) + 64'h40, 2, tc % 2 == 1);
      d.tc = 3'(tc);
      post(build(d));
    end
    begin
      tlp_desc_t d;
      d = completion(8'h00, 1, 3'd0);
      d.tc = 3'd2;
      post(build(d));
      d = message(3'b100, 8'h20, 0);
      d.tc = 3'd1;
      post(build(d));
    end
    drain();

    // payload against length, short and long, with and without digest
    for (int i = 0; i < 24; i++) begin
      tlp_desc_t d;
      case (i % 4)
        0: d = request(mem_window_base(i % 8) + 64'h80, $urandom_range(1, 64), 1'b1);
        1: d = request(64'h1_0000 + 64'h80, $urandom_range(1, 64), 1'b1);
        2: d = completion(cfg.sec_bus[(i+1)%8], $urandom_range(1, 64), 3'd0);
        default: d = request(mem_window_base(3), $urandom_range(1, 64), 1'b0);
      endcase
      d.td = i % 3 == 0;
      case ((i / 4) % 6)
        0: d.payload_adjust = -4;
        1: d.payload_adjust = 4;
        2: d.payload_adjust = 16 * $urandom_range(1, 40);
        3: d.payload_adjust = -4 * $urandom_range(1, int'(d.length));
        4: d.payload_adjust = 1;
        default: d.payload_adjust = 12;
      endcase
      if (!d.fmt[1] && d.payload_adjust < 0) d.payload_adjust = 4;
      post(build(d));
    end
    drain();

    // payload above the maximum payload size
    foreach (mps_list[i]) begin
      cfg.mps_bytes = mps_list[i];
      repeat (4) @(negedge clk);
      post(mwr(mem_window_base(1), mps_list[i] / 4));
      post(mwr(mem_window_base(1), mps_list[i] / 4 + 1));
      post(cpl(cfg.sec_bus[0], mps_list[i] / 4));
      post(cpl(8'h00, mps_list[i] / 4 + 1));
      post(mrd(mem_window_base(2), 1024));
      post(mwr(mem_window_base(1), 0));
      drain();
    end
    cfg.mps_bytes = 512;

    // a digest on a write or completion that a smaller egress mps would cut
    cfg.peer_mps_bytes[1] = 128;
    cfg.peer_mps_bytes[0] = 256;
    repeat (4) @(negedge clk);
    malformed_before = predicted_malformed;
    foreach (mps_list[i]) begin
      tlp_desc_t d;
      d = request(mem_window_base(1), mps_list[i] / 4, 1'b1);
      d.td = 1'b1;
      post(build(d));
      d = request(mem_window_base(1), 32, 1'b1);
      d.td = 1'b1;
      post(build(d));
      d = completion(cfg.sec_bus[0], mps_list[i] / 4, 3'd0);
      d.td = 1'b1;
      post(build(d));
      d = request(mem_window_base(1), mps_list[i] / 4, 1'b1);
      post(build(d));
    end
    drain();
    // writes of 256 and 512 bytes toward MPS 128, a completion of 512 bytes toward MPS 256
    if (predicted_malformed - malformed_before != 3) begin
      fail($sformatf(
           "%0d digest tlps judged malformed, 3 expected", predicted_malformed - malformed_before));
    end
    cfg.peer_mps_bytes[1] = 512;
    cfg.peer_mps_bytes[0] = 512;

    // 4 KB crossing
    post(mwr(mem_window_base(1) + 64'h0ffc, 1));
    post(mwr(mem_window_base(1) + 64'h0ffc, 2));
    post(mwr(mem_window_base(1) + 64'h0e00, 128));
    post(mwr(mem_window_base(1) + 64'h0e04, 128));
    post(mrd(pref_window_base(4) + 64'h1000, 1024));
    post(mrd(pref_window_base(4) + 64'h1004, 1024));
    post(mrd(64'h2000_0ff0, 4));
    post(mrd(64'h2000_0ff0, 5));
    begin
      tlp_desc_t d;
      d = other_request(3'd0, 5'h01, 2);
      d.address = 64'h0000_1ffc;
      post(build(d));
    end
  endtask

  // unsupported requests
  task automatic test_unsupported();
    bit [2:0] ur_fmt[] = '{
        3'd0,
        3'd2,
        3'd0,
        3'd1,
        3'd0,
        3'd2,
        3'd0,
        3'd2,
        3'd2,
        3'd3,
        3'd2,
        3'd3,
        3'd2,
        3'd3,
        3'd2
    };
    bit [4:0] ur_kind[] = '{
        5'h02,
        5'h02,
        5'h01,
        5'h01,
        5'h04,
        5'h04,
        5'h05,
        5'h05,
        5'h0c,
        5'h0c,
        5'h0d,
        5'h0d,
        5'h0e,
        5'h0e,
        5'h0e
    };
    int ur_length[] = '{1, 1, 4, 16, 1, 1, 1, 1, 1, 2, 2, 1, 2, 4, 8};
    foreach (ur_fmt[i]) begin
      tlp_desc_t d;
      d = other_request(ur_fmt[i], ur_kind[i], ur_length[i]);
      d.first_be = 4'($urandom);
      d.last_be = (ur_length[i] > 1) ? 4'($urandom) : 4'h0;
      post(build(d));
    end

    // requests aimed at the own secondary side
    post(mwr(mem_window_base(PORT) + 64'h100, 4));
    post(mrd(pref_window_base(PORT) + 64'h100, 16));
    post(msg(3'b010, 8'h7e, 0, cfg.sec_bus[PORT]));

    // byte count and lower address of the completion
    for (int i = 0; i < 40; i++) begin
      tlp_desc_t d;
      d = request(mem_window_base(PORT) + 64'($urandom_range(0, 255) * 4), $urandom_range(1, 8),
                  1'b0);
      if (i == 0) d.length = 10'd0;
      d.address[11:0] = 12'($urandom_range(0, 255) * 4);
      d.first_be = 4'($urandom);
      d.last_be = (d.length == 10'd1) ? 4'h0 : 4'($urandom);
      if (i % 3 == 0) d.kind = 5'h01;
      post(build(d));
    end

    // unsupported messages
    post(msg(3'b000, 8'h18));
    post(msg(3'b100, 8'h10));
    post(msg(3'b000, 8'h7e));
    post(msg(3'b101, 8'h1b));
    post(msg(3'b011, 8'h19));
    post(msg(3'b001, 8'h7e));
    post(msg(3'b000, 8'h50, 1));
    drain();

    cfg.bus_master = 1'b0;
    repeat (4) @(negedge clk);
    for (int i = 0; i < 10; i++) begin
      post(mrd(mem_window_base(pick_port()), $urandom_range(1, 64)));
      post(mwr(pref_window_base(pick_port()), $urandom_range(1, 64)));
    end
    drain();
    cfg.bus_master = 1'b1;
  endtask

  // terminated messages and intx
  task automatic test_messages();
    for (int i = 0; i < 60; i++) begin
      bit [7:0] code;
      code = 8'h20 + 8'($urandom_range(7));
      post(msg(coin() ? 3'b100 : 3'b000, code));
      if (i % 10 == 0) drain();
    end
    post(msg(3'b000, 8'h30));
    post(msg(3'b000, 8'h31));
    post(msg(3'b000, 8'h33));
    post(msg(3'b000, 8'h32));
    post(msg(3'b101, 8'h30));
    post(msg(3'b000, 8'h7f));
    post(msg(3'b100, 8'h7f, 4));
    post(msg(3'b000, 8'h7f, 16));
    post(msg(3'b110, 8'h21));
    post(msg(3'b111, 8'h25));
    post(msg(3'b110, 8'h30, 2));
    post(msg(3'b000, 8'h18));
    post(msg(3'b101, 8'h1a));
    post(msg(3'b101, 8'h1b));
    post(msg(3'b100, 8'h19));
    post(msg(3'b000, 8'h10));
    for (int n = 0; n < 4; n++) post(msg(3'b100, 8'h24 + 8'(n)));
    drain();
    for (int n = 0; n < 4; n++) begin
      post(msg(3'b100, 8'h20 + 8'(n)));
      drain();
    end
  endtask

  // ERR_FATAL under both of its codes, on every terminating route, without and with data
  task automatic test_err_fatal_codes();
    bit [7:0] codes [2] = '{8'h32, 8'h33};
    bit [2:0] routes[5] = '{3'b000, 3'b100, 3'b101, 3'b110, 3'b111};
    foreach (codes[c]) begin
      foreach (routes[r]) post(msg(routes[r], codes[c]));
      post(msg(3'b010, codes[c], 0, cfg.sec_bus[PORT]));
      post(msg(3'b000, codes[c], 2));
      drain();
    end
    for (int i = 0; i < 20; i++) begin
      post(msg(3'b000, coin() ? 8'h32 : 8'h33));
      post(msg(3'b000, 8'h30 + 8'($urandom_range(3))));
    end
    drain();
  endtask

  // poisoned tlps
  task automatic test_poisoned();
    for (int i = 0; i < 30; i++) begin
      tlp_desc_t d;
      case (i % 6)
        0: d = request(mem_window_base(pick_port()) + 64'h40, $urandom_range(1, 32), 1'b1);
        1: d = request(64'h0010_0000, $urandom_range(1, 32), 1'b1);
        2: d = completion(8'h00, $urandom_range(1, 32), 3'd0);
        3: d = completion(cfg.sec_bus[pick_port()], $urandom_range(1, 32), 3'd0);
        4: d = request(64'h0020_0000, $urandom_range(1, 32), 1'b0);
        default: d = message(3'b010, 8'h7f, 2);
      endcase
      d.ep = 1'b1;
      if (i % 6 == 5) d.target_id = {coin() ? 8'h00 : cfg.sec_bus[1], 8'h00};
      post(build(d));
    end
    begin
      tlp_desc_t d;
      d = request(64'h0010_0000, 4, 1'b1);
      d.ep = 1'b1;
      d.tc = 3'd1;
      post(build(d));
      d = other_request(3'd2, 5'h02, 1);
      d.ep = 1'b1;
      post(build(d));
      d = message(3'b000, 8'h7f, 1);
      d.ep = 1'b1;
      post(build(d));
    end
  endtask

  // a random tlp of any kind, mostly well formed
  function automatic tlp_bytes_t random_tlp();
    tlp_desc_t d;
    bit [63:0] address;
    int pick;
    int max_dw;
    max_dw = cfg.mps_bytes / 4;
    case ($urandom_range(
        5
    ))
      0: address = mem_window_base(pick_port()) + 64'($urandom_range(0, 4095) * 4);
      1: address = pref_window_base(pick_port()) + (64'($urandom) & 64'hffff_fffc);
      2: address = {32'h0, 32'($urandom) & 32'h7fff_fffc};
      3: address = {32'($urandom), 32'($urandom) & 32'hffff_fffc};
      default: address = mem_window_base(PORT) + 64'($urandom_range(0, 1023) * 4);
    endcase
    pick = $urandom_range(99);
    if (pick < 30) begin
      d = request(address, $urandom_range(1, max_dw), 1'b1);
    end else if (pick < 48) begin
      d = request(address, $urandom_range(0, 1023), 1'b0);
    end else if (pick < 63) begin
      d = completion(
          $urandom_range(
              3
          ) == 0 ? 8'h00 : 8'($urandom),
          $urandom_range(
              0, max_dw
          ),
          3'($urandom_range(
              1
          ) * $urandom_range(
              4))
      );
    end else if (pick < 75) begin
      d = message(
          3'($urandom_range(
              5
          )),
          coin() ? 8'h20 + 8'($urandom_range(
              7
          )) : 8'($urandom),
          coin() ? 0 : $urandom_range(
              1, 8)
      );
      d.target_id = {coin() ? 8'h00 : 8'($urandom), 8'h00};
      d.address = address;
    end else if (pick < 88) begin
      bit [2:0] fmt[] = '{
          3'd0,
          3'd2,
          3'd0,
          3'd1,
          3'd0,
          3'd2,
          3'd0,
          3'd2,
          3'd2,
          3'd3,
          3'd2,
          3'd3,
          3'd2
      };
      bit [4:0] kind[] = '{
          5'h02,
          5'h02,
          5'h01,
          5'h01,
          5'h04,
          5'h04,
          5'h05,
          5'h05,
          5'h0c,
          5'h0c,
          5'h0d,
          5'h0d,
          5'h0e
      };
      int k;
      k = $urandom_range(fmt.size() - 1);
      d = other_request(fmt[k], kind[k], $urandom_range(1, 4));
    end else begin
      d = other_request(3'($urandom), 5'($urandom), $urandom_range(1, 8));
    end

    // occasional damage
    if (d.kind != 5'h00 || $urandom_range(9) != 0) begin
      if (int'(d.address[11:0]) + 4 * int'(d.length) > 4096) d.address[11:0] = '0;
    end
    if ($urandom_range(49) == 0) d.tc = 3'($urandom_range(1, 7));
    if ($urandom_range(29) == 0) d.payload_adjust = 4 * $urandom_range(1, 3);
    if ($urandom_range(9) == 0) d.td = 1'b1;
    if ($urandom_range(19) == 0) d.ep = 1'b1;
    if ($urandom_range(29) == 0 && d.fmt[1]) d.length = 10'($urandom_range(max_dw + 1, 300));
    d.attr = 3'($urandom);
    return build(d);
  endfunction

  // tlps with no idle cycle between them, many of them one beat long
  task automatic test_back_to_back();
    int max_dw;
    max_dw = cfg.mps_bytes / 4;
    gap_percent = 0;
    back_to_back = 1'b1;
    for (int i = 0; i < 600; i++) begin
      int pick;
      pick = $urandom_range(3);
      case (pick)
        0: post(mwr(mem_window_base(pick_port()) + 64'($urandom_range(0, 1023) * 4), 1));
        1: post(mrd({32'h0, 32'($urandom) & 32'h7fff_fffc}, $urandom_range(1, 16)));
        2: post(cpl(8'h00, $urandom_range(0, 1)));
        default: post(random_tlp(), $urandom_range(19) != 0);
      endcase
    end
    drain();
    for (int i = 0; i < 200; i++)
      post(mwr(mem_window_base(pick_port()), $urandom_range(1, max_dw)));
    drain();
    back_to_back = 1'b0;
    gap_percent  = 20;
    $display("back_to_back: %0d tlps started right after an end beat", adjacent_starts);
    if (adjacent_starts < 400) fail("too few tlps were sent back to back");
  endtask

  // tlps with a bad lcrc leave no trace
  task automatic test_lcrc();
    for (int i = 0; i < 300; i++) begin
      post(random_tlp(), coin());
    end
  endtask

  // receiver overflow per class, then recovery
  task automatic test_overflow();
    returns_enabled = 1'b0;
    // posted data
    repeat (32) post_ungated(mwr(mem_window_base(1), 128));
    post_ungated(mwr(mem_window_base(1), 1));
    post_ungated(mwr(64'h1000, 1));
    drain();
    settle_credits();

    // posted headers
    returns_enabled = 1'b0;
    repeat (64) post_ungated(mwr(mem_window_base(2), 1));
    post_ungated(msg(3'b100, 8'h20));
    begin
      tlp_desc_t d;
      d = request(mem_window_base(2), 1, 1'b1);
      d.tc = 3'd3;
      post_ungated(build(d));
    end
    drain();
    settle_credits();

    // non-posted headers, a ur request counts too
    returns_enabled = 1'b0;
    repeat (30) post_ungated(mrd(mem_window_base(2), 16));
    post_ungated(build(other_request(3'd0, 5'h02, 1)));
    post_ungated(mrd(mem_window_base(PORT), 1));
    post_ungated(mrd(mem_window_base(3), 1));
    post_ungated(build(other_request(3'd0, 5'h04, 1)));
    drain();
    settle_credits();

    // completion data, then completion headers
    returns_enabled = 1'b0;
    repeat (10) post_ungated(cpl(8'h00, 128));
    post_ungated(cpl(8'h00, 1));
    post_ungated(cpl(8'h00, 0));
    drain();
    settle_credits();
    returns_enabled = 1'b0;
    repeat (64) post_ungated(cpl(cfg.sec_bus[0], 0));
    post_ungated(cpl(cfg.sec_bus[0], 0));
    post_ungated(cpl(8'd250, 0));
    drain();
  endtask

  // credit return and update requests under random traffic
  task automatic test_credits();
    return_delay_max = 300;
    gap_percent = 0;
    for (int i = 0; i < 1500; i++) begin
      tlp_desc_t d;
      case ($urandom_range(
          3
      ))
        0: d = request(mem_window_base(pick_port()), $urandom_range(1, 128), 1'b1);
        1: d = request(64'h10_0000, $urandom_range(1, 1024), 1'b0);
        2: d = completion(8'h00, $urandom_range(0, 128), 3'd0);
        default: d = message(3'b100, 8'h7f, $urandom_range(0, 4));
      endcase
      post(build(d));
    end
    settle_credits();
    return_delay_max = 5;
    gap_percent = 50;
    for (int i = 0; i < 300; i++) post(random_tlp());
  endtask

  // containment, link down and hot reset take the port off in mid-traffic
  task automatic port_off_set(int how, bit value);
    case (how)
      0: contained[PORT] = value;
      1: blocked[PORT] = value;
      default: hot_reset = value;
    endcase
  endtask

  // a port in fc_init2 is blocked toward the other inputs, and still takes what its link
  // delivers, because the tlp that ends fc_init2 arrives before dl_active
  task automatic test_fc_init2();
    port_off_set(1, 1'b1);
    fc_init2 = 1'b1;
    fc.init_done = 1'b0;
    repeat (4) @(negedge clk);
    for (int i = 0; i < 4; i++) send(mwr(mem_window_base(i % 3 + 1), 1 + 8 * i));
    send(mrd(mem_window_base(2), 16));
    drain();
    fc_init2 = 1'b0;
    port_off_set(1, 1'b0);
    fc.init_done = 1'b1;
    for (int i = 0; i < 4; i++) send(mwr(mem_window_base(3), 8 + 8 * i));
    drain();
  endtask

  task automatic test_contain();
    for (int how = 0; how < 3; how++) begin
      tlp_bytes_t b;
      outcome_t   o;

      // intx state and a half-written tlp are dropped
      post(msg(3'b100, 8'h21));
      post(mwr(mem_window_base(2), 64));
      drain();
      gap_percent = 0;
      b = mwr(mem_window_base(1), 128);
      o = no_outcome();
      o.out = OUT_REJECT;
      o.bytes = b;
      o.closing = 1'b1;
      expected_out.push_back(o);
      fork
        drive(b, 1'b1);
        begin
          repeat (12) @(negedge clk);
          port_off_set(how, 1'b1);
        end
      join

      // nothing is taken while the port is off
      for (int i = 0; i < 20; i++) drive(random_tlp(), 1'b1);
      repeat (10) @(negedge clk);
      if (intx !== 4'h0) fail($sformatf("intx %b while the port is off", intx));
      model_reset();
      returns.delete();

      // an access in the first cycle after release
      @(negedge clk);
      port_off_set(how, 1'b0);
      send(mwr(mem_window_base(3), 4));
      for (int c = 0; c < 3; c++) begin
        if (int'(fc.adv_hdr[c]) != INIT_HDR[c] || int'(fc.adv_data[c]) != INIT_DATA[c]) begin
          fail($sformatf(
               "class %0d advertises %0d/%0d after release", c, fc.adv_hdr[c], fc.adv_data[c]));
        end
      end
      drain();
      settle_credits();

      // off before the first beat reaches the store
      b = mwr(mem_window_base(1), 16);
      fork
        drive(b, 1'b1);
        begin
          @(negedge clk);
          port_off_set(how, 1'b1);
        end
      join
      repeat (10) @(negedge clk);
      model_reset();
      returns.delete();
      port_off_set(how, 1'b0);
      gap_percent = 20;
      for (int i = 0; i < 20; i++) post(random_tlp());
      drain();
    end
  endtask

  // block reset in mid-traffic
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      tlp_bytes_t b;
      gap_percent = 0;
      for (int i = 0; i < 10; i++) post(random_tlp());
      drain();
      b = mwr(mem_window_base(1), 128);
      fork
        drive(b, 1'b1);
        begin
          repeat (6 + 4 * round) @(negedge clk);
          rst_n = 1'b0;
        end
      join
      repeat (3) @(negedge clk);
      model_reset();
      returns.delete();
      rst_n = 1'b1;
      for (int c = 0; c < 3; c++) begin
        if (int'(fc.adv_hdr[c]) != INIT_HDR[c] || int'(fc.adv_data[c]) != INIT_DATA[c]) begin
          fail($sformatf(
               "class %0d advertises %0d/%0d after reset", c, fc.adv_hdr[c], fc.adv_data[c]));
        end
      end
      send(mwr(mem_window_base(4), 2));
      drain();
      gap_percent = 20;
      for (int i = 0; i < 20; i++) post(random_tlp());
      drain();
    end
  endtask

  // random configuration and traffic
  task automatic test_random();
    for (int round = 0; round < 10; round++) begin
      default_config();
      for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
        if ($urandom_range(3) == 0) begin
          cfg.mem_base[p]  = 12'($urandom);
          cfg.mem_limit[p] = cfg.mem_base[p] + 12'($urandom_range(0, 64));
        end
        if ($urandom_range(3) == 0) begin
          cfg.pref_base[p]  = {24'h00_0040, 20'($urandom)};
          cfg.pref_limit[p] = cfg.pref_base[p] + 44'($urandom);
        end
        if ($urandom_range(3) == 0) begin
          cfg.sec_bus[p] = 8'($urandom);
          cfg.sub_bus[p] = cfg.sec_bus[p] + 8'($urandom_range(0, 20));
        end
        cfg.mem_enable[p] = $urandom_range(7) != 0;
      end
      if ($urandom_range(5) == 0) cfg.sec_bus[pick_port()] = 8'h00;
      cfg.bus_master = $urandom_range(9) != 0;
      cfg.ido_cpl_en = coin();
      cfg.mps_bytes = mps_list[$urandom_range(2)];
      gap_percent = $urandom_range(0, 60);
      return_delay_max = $urandom_range(1, 200);
      repeat (4) @(negedge clk);
      for (int i = 0; i < 250; i++) post(random_tlp(), $urandom_range(19) != 0);
      drain();
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("room %p/%p, %0d returns pending, %0d tlps and %0d events expected", room_hdr,
               room_data, returns.size(), expected_out.size(), expected_events.size());
      $fatal(1, "watchdog expired in %s at cycle %0d", test_name, cycle);
    end
  end

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    sent = 0;
    committed = 0;
    gap_percent = 20;
    back_to_back = 1'b0;
    adjacent_starts = 0;
    returns_enabled = 1'b1;
    return_delay_max = 60;
    hot_reset = 1'b0;
    contained = '0;
    blocked = '0;
    fc_init2 = 1'b0;
    fc.init_done = 1'b0;
    default_config();
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    reset_block();
    fc.init_done = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "route_window": test_route_window();
      "route_id": test_route_id();
      "malformed": test_malformed();
      "unsupported": test_unsupported();
      "messages": test_messages();
      "err_fatal_codes": test_err_fatal_codes();
      "poisoned": test_poisoned();
      "lcrc": test_lcrc();
      "overflow": test_overflow();
      "credits": test_credits();
      "contain": test_contain();
      "fc_init2": test_fc_init2();
      "reset": test_reset();
      "random": test_random();
      "back_to_back": test_back_to_back();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    settle_credits();
    $display("%s: %0d tlps sent, %0d reached the store", test_name, sent, committed);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%s failed with %0d errors", test_name, errors);
    $finish;
  end

endmodule
