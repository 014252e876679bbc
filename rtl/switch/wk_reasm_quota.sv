module wk_reasm_quota
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_credit_if.ledger       credit,
    wk_reasm_ledger_if.ledger ledger,
    wk_err_if.src             err
);

  // Quotas are kept in pool cells and sum to the pool, so a tlp within its class's
  // quota always finds its cells. Each one holds two tlps of the largest size.
  localparam int QUOTA_P = 48;
  localparam int QUOTA_NP = 32;
  localparam int QUOTA_CPL = 48;
  localparam int QUOTA_W = $clog2(POOL_CELLS + 1);
  localparam logic [NUM_CLASSES-1:0][QUOTA_W-1:0] QUOTA_CELLS = {
    QUOTA_W'(QUOTA_CPL), QUOTA_W'(QUOTA_NP), QUOTA_W'(QUOTA_P)
  };
  localparam int RSV_DEPTH = 8;
  // every unit takes at least one cell, so a class never keeps more units than its quota
  localparam int KEPT_DEPTH = 48;

  if (QUOTA_P + QUOTA_NP + QUOTA_CPL > POOL_CELLS) begin : g_bad_quota
    $error("wk_reasm_quota: the output 8 quotas exceed the pool");
  end

  if (QUOTA_P > KEPT_DEPTH || QUOTA_NP > KEPT_DEPTH || QUOTA_CPL > KEPT_DEPTH) begin : g_bad_kept
    $error("wk_reasm_quota: a quota holds more units than its kept fifo");
  end

  // Cells a unit reserves from its header and data credits. A unit of several
  // tlps is one packed cell. One tlp takes at most 20 bytes besides its data,
  // so (data + 5) / 4 cells bound it.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DATA_CREDIT_W-1:0] unit_cells(input wk_need_t need);
    if (need.hdr > HDR_CREDIT_W'(1)) return DATA_CREDIT_W'(1);
    return (need.data + DATA_CREDIT_W'(5)) >> 2;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic wk_need_t cell_need(input wk_need_t need);
    wk_need_t cells;
    cells      = need;
    cells.hdr  = '0;
    cells.data = unit_cells(need);
    return cells;
  endfunction

  // reservations per input until the reassembly completes the unit
  logic                          ret_valid;
  logic                          ret_keep;

  // verilator lint_off UNUSEDSIGNAL
  // output 8 has no peer table, so the source of a return is not needed
  logic      [       PORT_W-1:0] ret_src;
  // verilator lint_on UNUSEDSIGNAL

  wk_class_e                     ret_cls;
  // the reservations carry cells in their data field and no header credits
  // verilator lint_off UNUSEDSIGNAL
  logic      [ HDR_CREDIT_W-1:0] ret_hdr;
  logic      [DATA_CREDIT_W-1:0] ret_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                          rsv_overflow;
  logic                          rsv_underflow;

  wk_tl_egress_rsv #(
      .DEPTH(RSV_DEPTH)
  ) u_rsv (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsv_valid      (credit.rsv_valid),
      .rsv_src        (credit.rsv_src),
      .rsv_need       (cell_need(credit.rsv_need)),
      .rsv_need_second(cell_need(credit.rsv_need_second)),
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
  logic      [NUM_CLASSES-1:0]              kept_push;
  logic      [NUM_CLASSES-1:0]              kept_ready;
  logic      [NUM_CLASSES-1:0]              kept_valid;
  logic      [NUM_CLASSES-1:0]              kept_pop;
  logic      [NUM_CLASSES-1:0][QUOTA_W-1:0] kept_head;

  // returns to the quota, one class a cycle
  logic                                     back_valid_q;
  wk_class_e                                back_cls_q;
  logic      [    QUOTA_W-1:0]              back_cells_q;
  logic                                     drop_back;

  assign drop_back = ret_valid && !ret_keep;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    // verilator lint_off UNUSEDSIGNAL
    // fill level is not needed, overflow shows up on in_ready
    logic [$clog2(KEPT_DEPTH+1)-1:0] kept_count;
    // verilator lint_on UNUSEDSIGNAL

    assign kept_push[cls] = ret_valid && ret_keep && ret_cls == wk_class_e'(cls);
    assign kept_pop[cls]  = ledger.left_valid && ledger.left_cls == wk_class_e'(cls);

    wk_fifo #(
        .WIDTH(QUOTA_W),
        .DEPTH(KEPT_DEPTH)
    ) u_kept (
        .clk      (clk),
        .rst_n    (rst_n && !ledger.clear),
        .in_valid (kept_push[cls]),
        .in_ready (kept_ready[cls]),
        .in_data  (QUOTA_W'(ret_data)),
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
      back_cls_q   <= ledger.left_cls;
      back_cells_q <= kept_head[ledger.left_cls];
    end
  end

  // cells left in each quota, negative only if a reservation overran it
  logic signed [NUM_CLASSES-1:0][QUOTA_W:0] left_q;
  logic        [NUM_CLASSES-1:0]            rsv_hit;
  logic        [NUM_CLASSES-1:0]            drop_hit;
  logic        [NUM_CLASSES-1:0]            back_hit;
  logic        [NUM_CLASSES-1:0]            overrun;

  // both cells of a grant are of one class, and each reserves the tlps starting in it
  logic                                     rsv_first;
  logic                                     rsv_second;
  logic        [    QUOTA_W-1:0]            first_cells;
  logic        [    QUOTA_W-1:0]            second_cells;
  logic        [    QUOTA_W-1:0]            rsv_cells;

  assign rsv_first = credit.rsv_valid && !credit.rsv_need.cont;
  assign rsv_second = credit.rsv_valid && credit.rsv_need_second.valid &&
      !credit.rsv_need_second.cont;
  assign first_cells = rsv_first ? QUOTA_W'(unit_cells(credit.rsv_need)) : '0;
  assign second_cells = rsv_second ? QUOTA_W'(unit_cells(credit.rsv_need_second)) : '0;
  assign rsv_cells = first_cells + second_cells;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      rsv_hit[cls]  = (rsv_first || rsv_second) && credit.rsv_need.cls == wk_class_e'(cls);
      drop_hit[cls] = drop_back && ret_cls == wk_class_e'(cls);
      back_hit[cls] = back_valid_q && back_cls_q == wk_class_e'(cls);
      overrun[cls]  = left_q[cls][QUOTA_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ledger.clear) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        left_q[cls] <= (QUOTA_W + 1)'(QUOTA_CELLS[cls]);
      end
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        left_q[cls] <= left_q[cls]
            - (rsv_hit[cls] ? (QUOTA_W + 1)'(rsv_cells) : '0)
            + (drop_hit[cls] ? (QUOTA_W + 1)'(ret_data) : '0)
            + (back_hit[cls] ? (QUOTA_W + 1)'(back_cells_q) : '0);
      end
    end
  end

  // The inputs test their need in credits, so the cells left are shown as
  // credits that no unit, nor two units of one grant, can fit without its
  // cells: C cells offer C headers and 4C - 10 data credits.
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_avail
    logic [QUOTA_W-1:0] cells;
    logic [QUOTA_W+1:0] data;

    assign cells = overrun[cls] ? '0 : left_q[cls][QUOTA_W-1:0];
    assign data = {cells, 2'b00};

    assign credit.avail[cls] = '{
            hdr_inf: 1'b0,
            hdr: HDR_CREDIT_W'(cells),
            data_inf: 1'b0,
            data: (data > (QUOTA_W + 2)'(10)) ? DATA_CREDIT_W'(data - (QUOTA_W + 2)'(10)) : '0
        };
  end

  assign credit.mps = MPS_512;

  // bookkeeping faults
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse <= '0;
    end else begin
      err.event_pulse <= '0;
      err.event_pulse[ERR_UNCORR_INTERNAL] <= rsv_overflow || rsv_underflow || |overrun ||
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
