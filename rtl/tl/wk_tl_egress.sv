module wk_tl_egress
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    wk_tlp_if.dst             tlp_in,
    wk_tlp_if.src             tlp_out,
    wk_fc_if.egress           fc,
    wk_credit_if.ledger       credit,
    wk_port_cfg_if.route      cfg,
    wk_reasm_ledger_if.ledger ledger,
    wk_contain_if.unit        contain,
    wk_err_if.src             err,
    wk_discard_if.src         discard,

    // reservations returned, for the peer table
    output logic                         rsv_ret_valid,
    output logic      [      PORT_W-1:0] rsv_ret_src,
    output wk_class_e                    rsv_ret_cls,
    output logic      [HDR_CREDIT_W-1:0] rsv_ret_hdr
);

  localparam int RSV_DEPTH = 8;

  typedef struct packed {
    logic [BEAT_W-1:0]   data;
    logic                sop;
    logic                eop;
    logic [NBYTES_W-1:0] nbytes;
    logic                nullify;
    wk_tlp_meta_t        meta;
  } beat_t;

  // reservations per input, returned when the reassembly completes a unit
  logic                          ret_valid;
  logic      [       PORT_W-1:0] ret_src;
  logic                          ret_keep;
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

  assign rsv_ret_valid = ret_valid;
  assign rsv_ret_src   = ret_src;
  assign rsv_ret_cls   = ret_cls;
  assign rsv_ret_hdr   = ret_hdr;

  // tlps above the mps, dropped at the check
  logic                                             reject;
  wk_class_e                                        refund_cls;
  logic      [DATA_CREDIT_W-1:0]                    refund_data;

  // tlps dropped while the port is blocked
  logic      [              1:0]                    block_drop;
  wk_class_e [              1:0]                    block_cls;

  // link partner ledger
  logic                                             init_done_q;
  logic                                             link_down;
  logic      [  NUM_CLASSES-1:0]                    hdr_inf;
  logic      [  NUM_CLASSES-1:0]                    data_inf;
  logic      [  NUM_CLASSES-1:0][ HDR_CREDIT_W-1:0] hdr_avail;
  logic      [  NUM_CLASSES-1:0][DATA_CREDIT_W-1:0] data_avail;
  logic      [  NUM_CLASSES-1:0]                    hdr_error;
  logic      [  NUM_CLASSES-1:0]                    data_error;

  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= fc.init_done;
  end

  assign link_down = init_done_q && !fc.init_done;

  // both cells of a grant are of one class, and each reserves the tlps starting in it
  logic                     rsv_first;
  logic                     rsv_second;
  logic [ HDR_CREDIT_W-1:0] rsv_hdr;
  logic [DATA_CREDIT_W-1:0] rsv_data;

  assign rsv_first = credit.rsv_valid && !credit.rsv_need.cont;
  assign rsv_second = credit.rsv_valid && credit.rsv_need_second.valid &&
      !credit.rsv_need_second.cont;
  assign rsv_hdr = (rsv_first ? credit.rsv_need.hdr : '0) +
      (rsv_second ? credit.rsv_need_second.hdr : '0);
  assign rsv_data = (rsv_first ? credit.rsv_need.data : '0) +
      (rsv_second ? credit.rsv_need_second.data : '0);

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    logic rsv_hit;
    logic ret_hit;
    logic reject_hit;
    logic kill_hit;
    logic refund_hit;

    assign rsv_hit = (rsv_first || rsv_second) && credit.rsv_need.cls == wk_class_e'(cls);
    assign ret_hit = ret_valid && ret_cls == wk_class_e'(cls);

    // an mps reject here and a killed host request at the reassembly can meet in one cycle
    assign reject_hit = reject && refund_cls == wk_class_e'(cls);
    assign kill_hit = ledger.refund_valid && ledger.refund_cls == wk_class_e'(cls);
    assign refund_hit = reject_hit || kill_hit;

    wk_tl_egress_field #(
        .WIDTH(HDR_CREDIT_W)
    ) u_hdr (
        .clk          (clk),
        .rst_n        (rst_n),
        .link_down    (link_down),
        .link_active  (fc.init_done),
        .clear        (ledger.clear),
        .lim_valid    (fc.lim_valid[cls]),
        .lim_value    (fc.lim_hdr[cls]),
        .lim_inf      (fc.lim_hdr_inf[cls]),
        .rsv_valid    (rsv_hit),
        .rsv_amount   (rsv_hdr),
        .ret_valid    (ret_hit),
        .ret_keep     (ret_keep),
        .ret_amount   (ret_hdr),
        .refund_valid (refund_hit),
        .refund_amount(HDR_CREDIT_W'(reject_hit) + (kill_hit ? ledger.refund_hdr : '0)),
        .infinite     (hdr_inf[cls]),
        .avail        (hdr_avail[cls]),
        .fc_error     (hdr_error[cls])
    );

    wk_tl_egress_field #(
        .WIDTH(DATA_CREDIT_W)
    ) u_data (
        .clk          (clk),
        .rst_n        (rst_n),
        .link_down    (link_down),
        .link_active  (fc.init_done),
        .clear        (ledger.clear),
        .lim_valid    (fc.lim_valid[cls]),
        .lim_value    (fc.lim_data[cls]),
        .lim_inf      (fc.lim_data_inf[cls]),
        .rsv_valid    (rsv_hit),
        .rsv_amount   (rsv_data),
        .ret_valid    (ret_hit),
        .ret_keep     (ret_keep),
        .ret_amount   (ret_data),
        .refund_valid (refund_hit),
        .refund_amount((reject_hit ? refund_data : '0) + (kill_hit ? ledger.refund_data : '0)),
        .infinite     (data_inf[cls]),
        .avail        (data_avail[cls]),
        .fc_error     (data_error[cls])
    );

    // nothing is offered before the link is active
    assign credit.avail[cls] = '{
            hdr_inf: fc.init_done && hdr_inf[cls],
            hdr: (fc.init_done && !hdr_inf[cls]) ? hdr_avail[cls] : '0,
            data_inf: fc.init_done && data_inf[cls],
            data: (fc.init_done && !data_inf[cls]) ? data_avail[cls] : '0
        };
  end

  assign credit.mps = cfg.mps;

  wk_tl_egress_claim u_claim (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_req  (credit.claim_req),
      .rsv_valid  (credit.rsv_valid),
      .rsv_src    (credit.rsv_src),
      .rsv_need   (credit.rsv_need),
      .blocked    (contain.blocked[PORT]),
      .claim_valid(credit.claim_valid),
      .claim_src  (credit.claim_src)
  );

  // input skid, then the mps check
  beat_t in_beat;
  beat_t skid_beat;
  logic skid_valid;
  logic skid_ready;

  // verilator lint_off UNUSEDSIGNAL
  // the skid's fill level is not needed here
  logic [1:0] skid_count;
  // verilator lint_on UNUSEDSIGNAL

  assign in_beat = '{
          data: tlp_in.data,
          sop: tlp_in.sop,
          eop: tlp_in.eop,
          nbytes: tlp_in.nbytes,
          nullify: tlp_in.nullify,
          meta: tlp_in.meta
      };

  wk_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tlp_in.valid),
      .in_ready (tlp_in.ready),
      .in_data  (in_beat),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_beat),
      .count    (skid_count)
  );

  // Every tlp was cut to the mps its egress had when it entered the block. One
  // above the current mps can only follow an mps change without the quiesce
  // that software owes, so it is dropped and logged rather than sent.
  wk_tl_egress_mps u_mps (
      .clk        (clk),
      .rst_n      (rst_n),
      .mps        (cfg.mps),
      .block      (contain.blocked[PORT]),
      .in_valid   (skid_valid),
      .in_ready   (skid_ready),
      .in_data    (skid_beat.data),
      .in_sop     (skid_beat.sop),
      .in_eop     (skid_beat.eop),
      .in_nbytes  (skid_beat.nbytes),
      .in_nullify (skid_beat.nullify),
      .in_meta    (skid_beat.meta),
      .out_valid  (tlp_out.valid),
      .out_ready  (tlp_out.ready),
      .out_data   (tlp_out.data),
      .out_sop    (tlp_out.sop),
      .out_eop    (tlp_out.eop),
      .out_nbytes (tlp_out.nbytes),
      .out_nullify(tlp_out.nullify),
      .out_meta   (tlp_out.meta),
      .reject     (reject),
      .refund_cls (refund_cls),
      .refund_data(refund_data),
      .block_drop (block_drop),
      .block_cls  (block_cls)
  );

  assign tlp_out.good = 1'b1;

  // A tlp dropped at the mps check is counted as a discard of its class and
  // raises no error, because only a missed quiesce by software causes it. Tlps
  // dropped while the port is blocked are counted the same way.
  localparam int PENDING_W = 8;

  logic      [NUM_CLASSES-1:0][PENDING_W-1:0] pending_q;
  logic      [NUM_CLASSES-1:0]                pending;
  wk_class_e                                  send_cls;

  always_comb begin
    send_cls = CLS_CPL;
    for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
      pending[cls] = pending_q[cls] != '0;
      if (pending[cls]) send_cls = wk_class_e'(cls);
    end
  end

  assign discard.valid = pending != '0;
  assign discard.port = PORT_W'(PORT);
  assign discard.kind = send_cls == CLS_P ? DISCARD_POSTED :
      send_cls == CLS_NP ? DISCARD_NONPOSTED : DISCARD_COMPLETION;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        pending_q[cls] <= pending_q[cls] +
            PENDING_W'(reject && refund_cls == wk_class_e'(cls)) +
            PENDING_W'(block_drop[0] && block_cls[0] == wk_class_e'(cls)) +
            PENDING_W'(block_drop[1] && block_cls[1] == wk_class_e'(cls)) -
            PENDING_W'(discard.valid && send_cls == wk_class_e'(cls));
      end
    end
  end

  // errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse <= '0;
    end else begin
      err.event_pulse <= '0;
      err.event_pulse[ERR_FC_PROTOCOL] <= |{hdr_error, data_error};
      err.event_pulse[ERR_UNCORR_INTERNAL] <= rsv_overflow || rsv_underflow;
    end
  end

  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;

endmodule
