package wk_contain_model_pkg;

  localparam int NUM_RP = 8;
  localparam int NUM_CLASSES = 24;
  localparam int NUM_KINDS = 6;
  localparam int TRIGGER_REASON = 'h1F;

  // error classes of the errors chapter: valid, correctable, header-carrying and message classes
  localparam bit [23:0] VALID = 24'h3F_FF3F;
  localparam bit [23:0] CORRECTABLE = 24'h00_003F;
  localparam bit [23:0] UNCORRECTABLE = VALID & ~CORRECTABLE;
  localparam bit [23:0] WITH_HEADER = (24'd1 << 10) | (24'd1 << 13) | (24'd1 << 14) | (24'd1 << 15) |
                                      (24'd1 << 16) | (24'd1 << 17);
  localparam bit [23:0] MESSAGE = (24'd1 << 5) | (24'd1 << 20) | (24'd1 << 21);
  localparam int UNSUPPORTED = 17;
  localparam bit [23:0] SEVERITY_RESET = 24'h2D_8B00;
  localparam bit [23:0] CONTAIN_RESET = 24'h2D_8900;

  typedef struct {
    bit [23:0] mask;
    bit [23:0] severity;
    bit [23:0] contain_en;
    bit [3:0]  report_en;
    bit [2:0]  root_en;
  } controls_t;

  typedef struct {
    bit        valid;
    bit [4:0]  first;
    bit        has_header;
    bit [31:0] header[4];
  } log_t;

  // what the testbench sees of the unit, taken once a cycle
  typedef struct {
    bit [23:0] err_status[NUM_RP];
    bit [4:0]  log_first[NUM_RP];
    bit        log_has_header[NUM_RP];
    bit        log_valid[NUM_RP];
    bit [31:0] log_header[NUM_RP][4];
    bit [31:0] count[NUM_RP][NUM_KINDS];
    bit        contained[NUM_RP];
    bit        contained_units[NUM_RP];
    bit        seq_active[NUM_RP];
    bit [2:0]  step[NUM_RP];
    bit [4:0]  reason[NUM_RP];
    bit [3:0]  forced[NUM_RP];
    bit        incomplete[NUM_RP];
    bit        flushing[NUM_RP];
    bit        blocked[NUM_RP+1];
    bit        dl_active[NUM_RP];
    int        devsta_seen[NUM_RP][4];
    int        port_error_seen[NUM_RP];
    int        host_error_seen;
  } observed_t;

  localparam bit [2:0] STEP_IDLE = 3'd0;
  localparam bit [2:0] STEP_HELD = 3'd6;

  class contain_model;
    int               host_errors;
    string            failures    [     $];
    controls_t        controls    [NUM_RP];
    bit        [23:0] status      [NUM_RP];
    log_t             log         [NUM_RP];
    int               devsta      [NUM_RP] [        4];
    int               port_errors [NUM_RP];
    bit               contained   [NUM_RP];
    bit               notify      [NUM_RP];
    bit               pending     [NUM_RP];
    bit               running     [NUM_RP];
    bit        [ 4:0] reason      [NUM_RP];
    bit        [ 3:0] forced      [NUM_RP];
    bit               incomplete  [NUM_RP];
    longint           counts      [NUM_RP] [NUM_KINDS];

    function new();
      reset();
    endfunction

    function automatic void reset();
      for (int p = 0; p < NUM_RP; p++) begin
        controls[p] = '{
            mask: 0,
            severity: SEVERITY_RESET,
            contain_en: CONTAIN_RESET,
            report_en: 0,
            root_en: 0
        };
        status[p] = 0;
        log[p].valid = 0;
        log[p].first = 0;
        log[p].has_header = 0;
        foreach (log[p].header[dw]) log[p].header[dw] = 0;
        foreach (devsta[p][k]) devsta[p][k] = 0;
        port_errors[p] = 0;
        contained[p] = 0;
        notify[p] = 0;
        pending[p] = 0;
        running[p] = 0;
        reason[p] = 0;
        forced[p] = 0;
        incomplete[p] = 0;
        foreach (counts[p][k]) counts[p][k] = 0;
      end
      host_errors = 0;
    endfunction

    function automatic void expect_value(string what, longint seen, longint expected);
      if (seen != expected)
        failures.push_back($sformatf("%s is %0h, expected %0h", what, seen, expected));
    endfunction

    // recorded errors of every port
    function automatic void check_errors(observed_t o);
      for (int p = 0; p < NUM_RP; p++) begin
        string name = $sformatf("port %0d ", p);
        expect_value({name, "error status"}, o.err_status[p], status[p]);
        expect_value({name, "log valid"}, o.log_valid[p], log[p].valid);
        if (log[p].valid) begin
          expect_value({name, "log first error"}, o.log_first[p], log[p].first);
          expect_value({name, "log has header"}, o.log_has_header[p], log[p].has_header);
          for (int dw = 0; dw < 4; dw++) begin
            expect_value($sformatf("%sheader log %0d", name, dw), o.log_header[p][dw],
                         log[p].header[dw]);
          end
        end
        for (int k = 0; k < 4; k++) begin
          expect_value($sformatf("%sdevice status %0d events", name, k), o.devsta_seen[p][k],
                       devsta[p][k]);
        end
        expect_value({name, "port error events"}, o.port_error_seen[p], port_errors[p]);
      end
      expect_value("host error events", o.host_error_seen, host_errors);
    endfunction

    // everything, at a point where no sequence runs
    function automatic void check_state(observed_t o);
      check_errors(o);
      for (int p = 0; p < NUM_RP; p++) begin
        string name = $sformatf("port %0d ", p);
        expect_value({name, "contained"}, o.contained[p], contained[p]);
        expect_value({name, "contained at the units"}, o.contained_units[p], contained[p]);
        expect_value({name, "sequence active"}, o.seq_active[p], 0);
        expect_value({name, "step"}, o.step[p], contained[p] ? STEP_HELD : STEP_IDLE);
        if (contained[p]) expect_value({name, "reason"}, o.reason[p], reason[p]);
        expect_value({name, "steps forced"}, o.forced[p], forced[p]);
        expect_value({name, "sequence incomplete"}, o.incomplete[p], incomplete[p]);
        expect_value({name, "flushing"}, o.flushing[p], 0);
        expect_value({name, "blocked"}, o.blocked[p], contained[p] || !o.dl_active[p]);
        for (int k = 0; k < NUM_KINDS; k++) begin
          expect_value($sformatf("%sdiscard counter %0d", name, k), o.count[p][k], counts[p][k]);
        end
      end
      expect_value("host port blocked", o.blocked[NUM_RP], 0);
    endfunction

    function automatic bit seq_active(int p);
      return pending[p] || notify[p] || running[p];
    endfunction

    // header log dwords, byte 4k of the tlp in bits 31:24 of dword k
    function automatic void header_dwords(bit [127:0] hdr, output bit [31:0] dwords[4]);
      for (int dw = 0; dw < 4; dw++) begin
        dwords[dw] = {hdr[32*dw+:8], hdr[32*dw+8+:8], hdr[32*dw+16+:8], hdr[32*dw+24+:8]};
      end
      if (!hdr[5]) dwords[3] = 0;
    endfunction

    // containment or port reset queued for a port, which clears the bound log of its last one
    function automatic void queue(int p);
      if (!pending[p] && !running[p]) begin
        pending[p] = 1;
        forced[p] = 0;
        incomplete[p] = 0;
      end
    endfunction

    function automatic void contain(int p, bit [4:0] why);
      if (contained[p]) return;
      contained[p] = 1;
      notify[p] = 1;
      reason[p] = why;
      queue(p);
    endfunction

    function automatic void port_reset(int p);
      if (!contained[p]) queue(p);
    endfunction

    function automatic void release_port(int p);
      if (contained[p] && !seq_active(p)) contained[p] = 0;
    endfunction

    // recording and reporting of the errors of one port detected in one cycle
    function automatic void record(int p, bit [23:0] events, bit hdr_valid, bit [127:0] hdr);
      controls_t c = controls[p];
      bit [23:0] detected = events & VALID;
      bit [23:0] unmasked = detected & ~c.mask;
      bit [23:0] uncorrectable = unmasked & UNCORRECTABLE;
      bit [2:0] reported = 0;
      int first = -1;

      if (detected == 0) return;
      if ((detected & CORRECTABLE) != 0) devsta[p][0]++;
      if ((detected & UNCORRECTABLE & ~c.severity) != 0) devsta[p][1]++;
      if ((detected & UNCORRECTABLE & c.severity) != 0) devsta[p][2]++;
      if (detected[UNSUPPORTED]) devsta[p][3]++;

      status[p] |= unmasked;
      for (int bit_index = NUM_CLASSES - 1; bit_index >= 0; bit_index--) begin
        if (uncorrectable[bit_index]) first = bit_index;
      end
      if (first >= 0 && !log[p].valid) begin
        log[p].valid = 1;
        log[p].first = 5'(first);
        log[p].has_header = WITH_HEADER[first] && hdr_valid;
        if (log[p].has_header) header_dwords(hdr, log[p].header);
        else foreach (log[p].header[dw]) log[p].header[dw] = 0;
      end

      for (int bit_index = 0; bit_index < NUM_CLASSES; bit_index++) begin
        if (unmasked[bit_index]) begin
          bit always_reported = MESSAGE[bit_index];
          if (CORRECTABLE[bit_index]) begin
            if (c.report_en[0] || always_reported) reported[0] = 1;
          end else begin
            int kind = c.severity[bit_index] ? 2 : 1;
            bit enabled = (bit_index == UNSUPPORTED) ? c.report_en[3] : c.report_en[kind];
            if (enabled || always_reported) reported[kind] = 1;
          end
        end
      end
      if ((reported & c.root_en) != 0) port_errors[p]++;

      if ((uncorrectable & c.contain_en) != 0) contain(p, 5'(first));
    endfunction
  endclass

endpackage
