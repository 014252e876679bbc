module wk_cfg_blk
  import wk_pkg::*;
  import wk_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // access to the register window, valid for one cycle
    input  logic        access,
    input  logic        write,
    input  logic [13:0] dword,
    input  logic [31:0] wdata,
    input  logic [ 3:0] be,
    output logic [31:0] rdata,

    wk_blk_cfg_if.cfg    blk,
    wk_scrub_stat_if.cfg scrub,
    wk_blk_stat_if.cfg   stat,

    // interrupt causes from the root ports
    input logic [NUM_ROOT_PORTS-1:0] port_error,
    input logic [NUM_ROOT_PORTS-1:0] port_contained,
    input logic                      host_error,

    output logic irq
);

  // dword offsets
  localparam logic [13:0] DW_BLK_ID = 14'h000;
  localparam logic [13:0] DW_CPL_PRESCALE = 14'h004;
  localparam logic [13:0] DW_CPL_TIMEOUT = 14'h005;
  localparam logic [13:0] DW_CLAIM_WAIT = 14'h006;
  localparam logic [13:0] DW_STALL_LIMIT = 14'h007;
  localparam logic [13:0] DW_SCRUB_CONTROL = 14'h008;
  localparam logic [13:0] DW_SCRUB_PASSES = 14'h009;
  localparam logic [13:0] DW_ECC_CORRECTED = 14'h00A;
  localparam logic [13:0] DW_ECC_UNCORRECTABLE = 14'h00B;
  localparam logic [13:0] DW_ECC_LAST = 14'h00C;
  localparam logic [13:0] DW_UPSET_STATUS = 14'h010;
  localparam logic [13:0] DW_UPSET_COUNT = 14'h011;
  localparam logic [13:0] DW_UPSET_LAST = 14'h012;
  localparam logic [13:0] DW_SCHED_TIMESLOTS = 14'h018;
  localparam logic [13:0] DW_SCHED_GRANTS = 14'h019;
  localparam logic [13:0] DW_SCHED_WEIGHT_SUM = 14'h01A;
  localparam logic [13:0] DW_SCHED_REVOKED = 14'h01B;
  localparam logic [13:0] DW_SCHED_CLAIMS = 14'h01C;
  localparam logic [13:0] DW_INT_STATUS = 14'h020;
  localparam logic [13:0] DW_INT_ENABLE = 14'h021;
  localparam logic [13:0] DW_HOST_DISCARDS = 14'h024;
  localparam logic [13:0] DW_HOST_TIMEOUTS = 14'h025;
  localparam logic [13:0] DW_HOST_WRITE_ERRORS = 14'h026;
  localparam logic [13:0] DW_HOST_UNCORRECTABLE = 14'h027;
  localparam logic [13:0] DW_PEER_AGE_LIMIT = 14'h028;
  localparam logic [13:0] DW_PEER_AGED = 14'h029;
  localparam logic [13:0] DW_PEER_AGED_LAST = 14'h02A;
  localparam logic [13:0] DW_HOST_STALE = 14'h02C;

  localparam logic [31:0] BLK_ID_VALUE = 32'h574B_0001;
  localparam logic [31:0] PRESCALE_RW = 32'h0000_FFFF;
  localparam logic [31:0] TIMEOUT_RW = 32'h00FF_FFFF;
  localparam logic [31:0] WAIT_RW = 32'h0000_FFFF;
  localparam logic [31:0] SCRUB_CONTROL_RW = 32'h0000_0001;
  localparam logic [31:0] INT_RW = 32'h000F_FFFF;
  localparam logic [31:0] PRESCALE_RESET = 32'h0000_017F;
  localparam logic [31:0] TIMEOUT_RESET = 32'h0000_C350;
  localparam logic [31:0] CLAIM_WAIT_RESET = 32'h0000_0040;
  localparam logic [31:0] STALL_LIMIT_RESET = 32'h0000_FFFF;
  localparam logic [31:0] SCRUB_CONTROL_RESET = 32'h0000_0001;
  localparam logic [31:0] PEER_AGE_RW = 32'h00FF_FFFF;
  localparam logic [31:0] PEER_AGE_RESET = 32'h0001_86A0;

  // interrupt status bits
  localparam int INT_PORT_CONTAINED = 8;
  localparam int INT_HOST_ERROR = 16;
  localparam int INT_SCRUB_UNCORR = 17;
  localparam int INT_UPSET = 18;
  localparam int INT_HOST_WRITE_ERROR = 19;

  localparam int LAST_VALID = 31;
  localparam int UPSET_STATUS_W = 8;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [31:0] mask);
    return (old & ~mask) | (value & mask);
  endfunction

  logic [31:0] write_mask;
  logic [31:0] ones_written;
  logic        wr;

  assign wr           = access && write;
  assign write_mask   = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  assign ones_written = wdata & write_mask;

  // control registers
  logic [31:0] prescale_q;
  logic [31:0] timeout_q;
  logic [31:0] claim_wait_q;
  logic [31:0] stall_limit_q;
  logic [31:0] scrub_control_q;
  logic [31:0] int_enable_q;
  logic [31:0] peer_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q      <= PRESCALE_RESET;
      timeout_q       <= TIMEOUT_RESET;
      claim_wait_q    <= CLAIM_WAIT_RESET;
      stall_limit_q   <= STALL_LIMIT_RESET;
      scrub_control_q <= SCRUB_CONTROL_RESET;
      int_enable_q    <= '0;
      peer_age_q      <= PEER_AGE_RESET;
    end else if (wr) begin
      unique case (dword)
        DW_CPL_PRESCALE: prescale_q <= merge(prescale_q, wdata, write_mask & PRESCALE_RW);
        DW_CPL_TIMEOUT: timeout_q <= merge(timeout_q, wdata, write_mask & TIMEOUT_RW);
        DW_CLAIM_WAIT: claim_wait_q <= merge(claim_wait_q, wdata, write_mask & WAIT_RW);
        DW_STALL_LIMIT: stall_limit_q <= merge(stall_limit_q, wdata, write_mask & WAIT_RW);
        DW_SCRUB_CONTROL: begin
          scrub_control_q <= merge(scrub_control_q, wdata, write_mask & SCRUB_CONTROL_RW);
        end
        DW_INT_ENABLE: int_enable_q <= merge(int_enable_q, wdata, write_mask & INT_RW);
        DW_PEER_AGE_LIMIT: peer_age_q <= merge(peer_age_q, wdata, write_mask & PEER_AGE_RW);
        default: ;
      endcase
    end
  end

  assign blk.prescale       = prescale_q[15:0];
  assign blk.cpl_timeout    = timeout_q[23:0];
  assign blk.claim_wait     = claim_wait_q[15:0];
  assign blk.stall_limit    = stall_limit_q[15:0];
  assign blk.scrub_enable   = scrub_control_q[0];
  assign blk.peer_age_limit = peer_age_q[PEER_AGE_W-1:0];

  // interrupt status, a cause in the cycle of its clearing write stays set
  logic [31:0] int_status_q;
  logic [31:0] int_set;
  logic [31:0] int_clear;

  always_comb begin
    int_set = '0;
    int_set[NUM_ROOT_PORTS-1:0] = port_error;
    int_set[INT_PORT_CONTAINED+:NUM_ROOT_PORTS] = port_contained;
    int_set[INT_HOST_ERROR] = host_error;
    int_set[INT_SCRUB_UNCORR] = scrub.dbe_event;
    int_set[INT_UPSET] = scrub.upset_event;
    int_set[INT_HOST_WRITE_ERROR] = stat.host_write_error;
    int_clear = (wr && dword == DW_INT_STATUS) ? ones_written & INT_RW : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      irq          <= |(int_status_q & int_enable_q);
    end
  end

  // scrubber logs, cleared in the scrubber
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub.ecc_last_clear     <= 1'b0;
      scrub.upset_status_clear <= '0;
      scrub.upset_last_clear   <= 1'b0;
    end else begin
      scrub.ecc_last_clear <= wr && dword == DW_ECC_LAST && ones_written[LAST_VALID];
      scrub.upset_status_clear <= (wr && dword == DW_UPSET_STATUS) ?
          ones_written[UPSET_STATUS_W-1:0] : '0;
      scrub.upset_last_clear <= wr && dword == DW_UPSET_LAST && ones_written[LAST_VALID];
    end
  end

  // The scrubber's counters cannot be cleared or saturated from here, so each
  // register counts their increments in a counter of its own.
  localparam int NUM_FOLLOW = 4;
  localparam int FOLLOW_PASSES = 0;
  localparam int FOLLOW_CORRECTED = 1;
  localparam int FOLLOW_UNCORRECTABLE = 2;
  localparam int FOLLOW_UPSETS = 3;

  logic [NUM_FOLLOW-1:0][COUNT_W-1:0] follow_source;
  logic [NUM_FOLLOW-1:0][COUNT_W-1:0] follow_last_q;
  logic [NUM_FOLLOW-1:0][COUNT_W-1:0] follow_delta_q;
  logic [NUM_FOLLOW-1:0][COUNT_W-1:0] follow_value;
  logic [NUM_FOLLOW-1:0][       13:0] follow_dword;

  assign follow_source[FOLLOW_PASSES]        = scrub.passes;
  assign follow_source[FOLLOW_CORRECTED]     = scrub.ecc_corrected;
  assign follow_source[FOLLOW_UNCORRECTABLE] = scrub.ecc_uncorrectable;
  assign follow_source[FOLLOW_UPSETS]        = scrub.upset_count;
  assign follow_dword[FOLLOW_PASSES]         = DW_SCRUB_PASSES;
  assign follow_dword[FOLLOW_CORRECTED]      = DW_ECC_CORRECTED;
  assign follow_dword[FOLLOW_UNCORRECTABLE]  = DW_ECC_UNCORRECTABLE;
  assign follow_dword[FOLLOW_UPSETS]         = DW_UPSET_COUNT;

  for (genvar f = 0; f < NUM_FOLLOW; f++) begin : g_follow
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        follow_last_q[f]  <= '0;
        follow_delta_q[f] <= '0;
      end else begin
        follow_last_q[f]  <= follow_source[f];
        follow_delta_q[f] <= follow_source[f] - follow_last_q[f];
      end
    end

    wk_reg_counter #(
        .INC_W(COUNT_W)
    ) u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(wr && be != '0 && dword == follow_dword[f]),
        .inc  (follow_delta_q[f]),
        .value(follow_value[f])
    );
  end

  // scheduler and host port counters
  logic [COUNT_W-1:0] timeslots;
  logic [COUNT_W-1:0] grants;
  logic [COUNT_W-1:0] weight_sum;
  logic [COUNT_W-1:0] revoked;
  logic [COUNT_W-1:0] claims;
  logic [COUNT_W-1:0] host_discards;
  logic [COUNT_W-1:0] host_timeouts;
  logic [COUNT_W-1:0] host_write_errors;
  logic [COUNT_W-1:0] host_uncorr;

  logic               clear_any;

  assign clear_any = wr && be != '0;

  wk_reg_counter #(
      .INC_W(1)
  ) u_timeslots (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_SCHED_TIMESLOTS),
      .inc  (stat.timeslot),
      .value(timeslots)
  );

  wk_reg_counter #(
      .INC_W(SCHED_GRANT_W)
  ) u_grants (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_SCHED_GRANTS),
      .inc  (stat.grants),
      .value(grants)
  );

  wk_reg_counter #(
      .INC_W(SCHED_WEIGHT_SUM_W)
  ) u_weight_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_SCHED_WEIGHT_SUM),
      .inc  (stat.weight_sum),
      .value(weight_sum)
  );

  wk_reg_counter #(
      .INC_W(SCHED_GRANT_W)
  ) u_revoked (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_SCHED_REVOKED),
      .inc  (stat.revoked),
      .value(revoked)
  );

  wk_reg_counter #(
      .INC_W(SCHED_CLAIM_W)
  ) u_claims (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_SCHED_CLAIMS),
      .inc  (stat.claims),
      .value(claims)
  );

  wk_reg_counter #(
      .INC_W(HOST_DISCARD_W)
  ) u_host_discards (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_HOST_DISCARDS),
      .inc  (stat.host_discard),
      .value(host_discards)
  );

  wk_reg_counter #(
      .INC_W(1)
  ) u_host_timeouts (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_HOST_TIMEOUTS),
      .inc  (stat.host_timeout),
      .value(host_timeouts)
  );

  wk_reg_counter #(
      .INC_W(1)
  ) u_host_write_errors (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_HOST_WRITE_ERRORS),
      .inc  (stat.host_write_error),
      .value(host_write_errors)
  );

  wk_reg_counter #(
      .INC_W(HOST_DISCARD_W)
  ) u_host_uncorr (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_HOST_UNCORRECTABLE),
      .inc  (stat.host_uncorr),
      .value(host_uncorr)
  );

  // stale responses and requests of closed inputs at the host port
  logic [COUNT_W-1:0] host_stale;

  wk_reg_counter #(
      .INC_W(HOST_STALE_W)
  ) u_host_stale (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_HOST_STALE),
      .inc  (stat.host_stale),
      .value(host_stale)
  );

  // aged peer requests, the last one held until its VALID is written with 1
  logic [COUNT_W-1:0] peer_aged;
  logic [       31:0] peer_last_q;

  wk_reg_counter #(
      .INC_W(PEER_AGED_W)
  ) u_peer_aged (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_any && dword == DW_PEER_AGED),
      .inc  (stat.peer_aged),
      .value(peer_aged)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_last_q <= '0;
    end else if (stat.peer_aged != '0) begin
      peer_last_q <= {
        1'b1, 4'b0, stat.peer_aged_port, stat.peer_aged_requester, stat.peer_aged_tag
      };
    end else if (wr && dword == DW_PEER_AGED_LAST && ones_written[LAST_VALID]) begin
      peer_last_q[LAST_VALID] <= 1'b0;
    end
  end

  // read data
  always_comb begin
    rdata = '0;
    unique case (dword)
      DW_BLK_ID: rdata = BLK_ID_VALUE;
      DW_CPL_PRESCALE: rdata = prescale_q & PRESCALE_RW;
      DW_CPL_TIMEOUT: rdata = timeout_q & TIMEOUT_RW;
      DW_CLAIM_WAIT: rdata = claim_wait_q & WAIT_RW;
      DW_STALL_LIMIT: rdata = stall_limit_q & WAIT_RW;
      DW_SCRUB_CONTROL: rdata = scrub_control_q & SCRUB_CONTROL_RW;
      DW_SCRUB_PASSES: rdata = follow_value[FOLLOW_PASSES];
      DW_ECC_CORRECTED: rdata = follow_value[FOLLOW_CORRECTED];
      DW_ECC_UNCORRECTABLE: rdata = follow_value[FOLLOW_UNCORRECTABLE];
      DW_ECC_LAST: rdata = scrub.ecc_last;
      DW_UPSET_STATUS: rdata = 32'(scrub.upset_status);
      DW_UPSET_COUNT: rdata = follow_value[FOLLOW_UPSETS];
      DW_UPSET_LAST: rdata = scrub.upset_last;
      DW_SCHED_TIMESLOTS: rdata = timeslots;
      DW_SCHED_GRANTS: rdata = grants;
      DW_SCHED_WEIGHT_SUM: rdata = weight_sum;
      DW_SCHED_REVOKED: rdata = revoked;
      DW_SCHED_CLAIMS: rdata = claims;
      DW_INT_STATUS: rdata = int_status_q & INT_RW;
      DW_INT_ENABLE: rdata = int_enable_q & INT_RW;
      DW_HOST_DISCARDS: rdata = host_discards;
      DW_HOST_TIMEOUTS: rdata = host_timeouts;
      DW_HOST_WRITE_ERRORS: rdata = host_write_errors;
      DW_HOST_UNCORRECTABLE: rdata = host_uncorr;
      DW_PEER_AGE_LIMIT: rdata = peer_age_q & PEER_AGE_RW;
      DW_PEER_AGED: rdata = peer_aged;
      DW_PEER_AGED_LAST: rdata = peer_last_q;
      DW_HOST_STALE: rdata = host_stale;
      default: rdata = '0;
    endcase
  end

endmodule
