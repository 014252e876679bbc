module wk_reasm_quota
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_credit_if.ledger       credit,
    wk_reasm_ledger_if.ledger ledger,
    wk_err_if.src             err
);

  // each quota holds nine partial tlps of the largest size, one header and 32 data
  // credits each, so a partial tlp at output 8 can always complete
  localparam logic [NUM_CLASSES-1:0][HDR_CREDIT_W-1:0] QUOTA_HDR = {8'd16, 8'd16, 8'd16};
  localparam logic [NUM_CLASSES-1:0][DATA_CREDIT_W-1:0] QUOTA_DATA = {12'd288, 12'd16, 12'd288};
  localparam int RSV_DEPTH = 8;
  localparam int KEPT_DEPTH = 16;

  // reservations per input until the reassembly completes the unit
  logic                          ret_valid;
  logic                          ret_keep;

  // verilator lint_off UNUSEDSIGNAL
  // output 8 has no peer table, so the source of a return is not needed
  logic      [       PORT_W-1:0] ret_src;
  // verilator lint_on UNUSEDSIGNAL

  wk_class_e                     ret_cls;
  logic      [ HDR_CREDIT_W-1:0] ret_hdr;
  logic      [DATA_CREDIT_W-1:0] ret_data;
  logic                          rsv_overflow;
  logic                          rsv_underflow;

  wk_tl_egress_rsv #(
      .DEPTH(RSV_DEPTH)
  ) u_rsv (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsv_valid      (credit.rsv_valid),
      .rsv_src        (credit.rsv_src),
      .rsv_need       (credit.rsv_need),
      .rsv_need_second(credit.rsv_need_second),
      .unit_valid     (ledger.unit_valid),
      .unit_src       (ledger.unit_src),
      .unit_drop      (ledger.unit_drop),
      .purge_valid    (ledger.purge_valid),
      .purge_src      (ledger.purge_src),
      .purge_busy     (ledger.purge_busy),
      .clear          (ledger.clear),
      .ret_valid      (ret_valid),
      .ret_src        (ret_src),
      .ret_keep       (ret_keep),
      .ret_cls        (ret_cls),
      .ret_hdr        (ret_hdr),
      .ret_data       (ret_data),
      .overflow       (rsv_overflow),
      .underflow      (rsv_underflow)
  );

  // kept units wait per class until they leave the pool, in release order
  typedef struct packed {
    logic [HDR_CREDIT_W-1:0]  hdr;
    logic [DATA_CREDIT_W-1:0] data;
  } kept_t;

  logic      [  NUM_CLASSES-1:0] kept_push;
  logic      [  NUM_CLASSES-1:0] kept_ready;
  logic      [  NUM_CLASSES-1:0] kept_valid;
  logic      [  NUM_CLASSES-1:0] kept_pop;
  kept_t     [  NUM_CLASSES-1:0] kept_head;

  // returns to the quota, one class a cycle
  logic                          back_valid_q;
  wk_class_e                     back_cls_q;
  logic      [ HDR_CREDIT_W-1:0] back_hdr_q;
  logic      [DATA_CREDIT_W-1:0] back_data_q;
  logic                          drop_back;

  assign drop_back = ret_valid && !ret_keep;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    // verilator lint_off UNUSEDSIGNAL
    // fill level is not needed, overflow shows up on in_ready
    logic [$clog2(KEPT_DEPTH+1)-1:0] kept_count;
    // verilator lint_on UNUSEDSIGNAL

    assign kept_push[cls] = ret_valid && ret_keep && ret_cls == wk_class_e'(cls);
    assign kept_pop[cls]  = ledger.left_valid && ledger.left_cls == wk_class_e'(cls);

    wk_fifo #(
        .WIDTH($bits(kept_t)),
        .DEPTH(KEPT_DEPTH)
    ) u_kept (
        .clk      (clk),
        .rst_n    (rst_n && !ledger.clear),
        .in_valid (kept_push[cls]),
        .in_ready (kept_ready[cls]),
        .in_data  (kept_t'({ret_hdr, ret_data})),
        .out_valid(kept_valid[cls]),
        .out_ready(kept_pop[cls]),
        .out_data (kept_head[cls]),
        .count    (kept_count)
    );
  end

  // a unit leaves at least a cycle after its completion, so the kept fifo head is
  // always there when left_valid arrives
  always_ff @(posedge clk) begin
    if (!rst_n || ledger.clear) begin
      back_valid_q <= 1'b0;
    end else begin
      back_valid_q <= ledger.left_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ledger.left_valid) begin
      back_cls_q  <= ledger.left_cls;
      back_hdr_q  <= kept_head[ledger.left_cls].hdr;
      back_data_q <= kept_head[ledger.left_cls].data;
    end
  end

  // what is left of each quota, negative only if a reservation overran it
  logic signed [  NUM_CLASSES-1:0][ HDR_CREDIT_W:0] hdr_left_q;
  logic signed [  NUM_CLASSES-1:0][DATA_CREDIT_W:0] data_left_q;
  logic        [  NUM_CLASSES-1:0]                  rsv_hit;
  logic        [  NUM_CLASSES-1:0]                  drop_hit;
  logic        [  NUM_CLASSES-1:0]                  back_hit;

  // both cells of a grant are of one class, and each reserves the tlps starting in it
  logic                                             rsv_first;
  logic                                             rsv_second;
  logic        [ HDR_CREDIT_W-1:0]                  rsv_hdr;
  logic        [DATA_CREDIT_W-1:0]                  rsv_data;

  assign rsv_first = credit.rsv_valid && !credit.rsv_need.cont;
  assign rsv_second = credit.rsv_valid && credit.rsv_need_second.valid &&
      !credit.rsv_need_second.cont;
  assign rsv_hdr = (rsv_first ? credit.rsv_need.hdr : '0) +
      (rsv_second ? credit.rsv_need_second.hdr : '0);
  assign rsv_data = (rsv_first ? credit.rsv_need.data : '0) +
      (rsv_second ? credit.rsv_need_second.data : '0);

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      rsv_hit[cls]  = (rsv_first || rsv_second) && credit.rsv_need.cls == wk_class_e'(cls);
      drop_hit[cls] = drop_back && ret_cls == wk_class_e'(cls);
      back_hit[cls] = back_valid_q && back_cls_q == wk_class_e'(cls);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ledger.clear) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_left_q[cls]  <= (HDR_CREDIT_W + 1)'(QUOTA_HDR[cls]);
        data_left_q[cls] <= (DATA_CREDIT_W + 1)'(QUOTA_DATA[cls]);
      end
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_left_q[cls] <= hdr_left_q[cls]
            - (rsv_hit[cls] ? (HDR_CREDIT_W + 1)'(rsv_hdr) : '0)
            + (drop_hit[cls] ? (HDR_CREDIT_W + 1)'(ret_hdr) : '0)
            + (back_hit[cls] ? (HDR_CREDIT_W + 1)'(back_hdr_q) : '0);
        data_left_q[cls] <= data_left_q[cls]
            - (rsv_hit[cls] ? (DATA_CREDIT_W + 1)'(rsv_data) : '0)
            + (drop_hit[cls] ? (DATA_CREDIT_W + 1)'(ret_data) : '0)
            + (back_hit[cls] ? (DATA_CREDIT_W + 1)'(back_data_q) : '0);
      end
    end
  end

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_avail
    assign credit.avail[cls] = '{
            hdr_inf: 1'b0,
            hdr: hdr_left_q[cls][HDR_CREDIT_W] ? '0 : hdr_left_q[cls][HDR_CREDIT_W-1:0],
            data_inf: 1'b0,
            data: data_left_q[cls][DATA_CREDIT_W] ? '0 : data_left_q[cls][DATA_CREDIT_W-1:0]
        };
  end

  assign credit.mps = MPS_512;

  // bookkeeping faults
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse <= '0;
    end else begin
      err.event_pulse <= '0;
      err.event_pulse[ERR_UNCORR_INTERNAL] <= rsv_overflow || rsv_underflow ||
          |(kept_push & ~kept_ready) || |(kept_pop & ~kept_valid);
    end
  end

  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;

  wk_tl_egress_claim u_claim (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_req  (credit.claim_req),
      .rsv_valid  (credit.rsv_valid),
      .rsv_src    (credit.rsv_src),
      .rsv_need   (credit.rsv_need),
      .blocked    (1'b0),
      .claim_valid(credit.claim_valid),
      .claim_src  (credit.claim_src)
  );

endmodule
