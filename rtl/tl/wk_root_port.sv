module wk_root_port
  import wk_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // link boundary
    input  logic      link_up,
    input  wk_rate_e  link_rate,
    input  wk_width_e link_width,
    output logic      link_disable,
    output logic      link_retrain,

    input logic                   rx_valid,
    input logic    [  BEAT_W-1:0] rx_data,
    input logic                   rx_sop,
    input logic                   rx_eop,
    input wk_pkt_e                rx_type,
    input logic    [NBYTES_W-1:0] rx_nbytes,

    output logic                   tx_valid,
    input  logic                   tx_ready,
    output logic    [  BEAT_W-1:0] tx_data,
    output logic                   tx_sop,
    output logic                   tx_eop,
    output wk_pkt_e                tx_type,
    output logic    [NBYTES_W-1:0] tx_nbytes,
    output logic                   tx_nullify,

    // switch side
    wk_tlp_if.src             voq_tlp,
    wk_tlp_if.dst             reasm_tlp,
    wk_credit_ret_if.ingress  credit_ret,
    wk_credit_if.ledger       credit,
    wk_credit_if.peer         peer_credit,
    wk_reasm_ledger_if.ledger ledger,
    wk_port_cfg_if.port       cfg,
    wk_port_cfg_if.route      route      [NUM_ROOT_PORTS],
    wk_contain_if.unit        contain,

    // reports
    wk_err_if.src         err,
    wk_upset_if.src       upset,
    wk_scrub_if.ram       scrub,
    wk_discard_if.src     dll_discard,
    wk_replay_drop_if.src replay_drop,
    wk_discard_if.src     egress_discard,

    // cells reaching output p and cells leaving input p, and the matching, for the peer table
    wk_cell_if.dst      to_output,
    wk_cell_if.dst      from_input,
    wk_xbar_cfg_if.pool xbar_cfg,

    // completions at their verdict in input p and the ends of its flushes, for the peer table
    input logic              cpl_drop,
    input logic              cpl_keep,
    input logic [BEAT_W-1:0] cpl_hdr,
    input logic [PORT_W-1:0] cpl_dest,
    input logic              flushed_valid,
    input logic [PORT_W-1:0] flushed_port,

    // peer table ageing on the completion tracker's time base, and its log
    input  logic                  time_tick,
    input  logic [PEER_AGE_W-1:0] peer_age_limit,
    output logic                  aged_valid,
    output logic [          15:0] aged_requester,
    output logic [           7:0] aged_tag,
    output logic                  answered,

    // port state toward containment, and the flush of every root port for the peer table
    input  logic                      flushing,
    output logic                      dl_active,
    input  logic [NUM_ROOT_PORTS-1:0] requester_reset,

    // terminated messages
    output logic [3:0] intx,
    output logic       msg_dropped
);

  wk_tlp_if rx_tlp ();
  wk_tlp_if tx_tlp ();
  wk_tlp_if ingress_tlp ();
  wk_tlp_if answer_tlp ();
  wk_credit_ret_if ingress_ret ();
  wk_fc_if fc ();
  wk_err_if dll_err ();
  wk_err_if ingress_err ();
  wk_err_if egress_err ();
  logic fc_init2;

  // forwarded peer requests
  localparam int ENTRY_COUNT_W = $clog2(PEER_TABLE_ENTRIES + 1);

  logic      [   XBAR_LANES-1:0] enter_valid;
  logic      [   XBAR_LANES-1:0] leave_valid;
  logic                          peer_rsv_valid;
  logic      [ENTRY_COUNT_W-1:0] peer_rsv_count;
  logic                          peer_ret_valid;
  logic      [ENTRY_COUNT_W-1:0] peer_free;
  logic                          peer_overflow;
  logic                          answer_dropped;
  logic                          answer_sent;
  logic                          rsv_first;
  logic                          rsv_second;
  logic                          rsv_ret_valid;
  logic      [       PORT_W-1:0] rsv_ret_src;
  wk_class_e                     rsv_ret_cls;

  // verilator lint_off UNUSEDSIGNAL
  // the two cells of a grant hold at most eight requests, so the upper header bits stay zero
  logic      [ HDR_CREDIT_W-1:0] rsv_ret_hdr;
  // verilator lint_on UNUSEDSIGNAL

  wk_dll #(
      .PORT(PORT)
  ) u_dll (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_rate   (link_rate),
      .link_width  (link_width),
      .link_disable(link_disable),
      .link_retrain(link_retrain),
      .fc_init2    (fc_init2),
      .rx_valid    (rx_valid),
      .rx_data     (rx_data),
      .rx_sop      (rx_sop),
      .rx_eop      (rx_eop),
      .rx_type     (rx_type),
      .rx_nbytes   (rx_nbytes),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .tx_data     (tx_data),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_type     (tx_type),
      .tx_nbytes   (tx_nbytes),
      .tx_nullify  (tx_nullify),
      .rx_tlp      (rx_tlp),
      .tx_tlp      (tx_tlp),
      .fc          (fc),
      .cfg         (cfg),
      .contained   (contain.contained[PORT]),
      .flushing    (flushing),
      .err         (dll_err),
      .upset       (upset),
      .scrub       (scrub),
      .discard     (dll_discard),
      .replay_drop (replay_drop)
  );

  wk_tl_ingress #(
      .PORT(PORT)
  ) u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx_tlp),
      .tlp_out    (ingress_tlp),
      .fc         (fc),
      .credit_ret (ingress_ret),
      .route      (route),
      .cfg        (cfg),
      .contain    (contain),
      .err        (ingress_err),
      .intx       (intx),
      .msg_dropped(msg_dropped),
      .fc_init2   (fc_init2)
  );

  wk_tl_egress #(
      .PORT(PORT)
  ) u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .tlp_in       (reasm_tlp),
      .tlp_out      (tx_tlp),
      .fc           (fc),
      .credit       (credit),
      .cfg          (route[PORT]),
      .ledger       (ledger),
      .contain      (contain),
      .err          (egress_err),
      .discard      (egress_discard),
      .rsv_ret_valid(rsv_ret_valid),
      .rsv_ret_src  (rsv_ret_src),
      .rsv_ret_cls  (rsv_ret_cls),
      .rsv_ret_hdr  (rsv_ret_hdr)
  );

  // requests from root-port inputs arriving at output p, completions leaving input p
  for (genvar lane = 0; lane < XBAR_LANES; lane++) begin : g_lane
    logic [2:0] arrive_format;
    logic [4:0] arrive_kind;
    logic [4:0] leave_kind;

    assign arrive_format = tlp_fmt(to_output.data[lane]);
    assign arrive_kind = tlp_type(to_output.data[lane]);
    assign enter_valid[lane] = to_output.sop[lane] && !to_output.uerr[lane] &&
        !to_output.kill[lane] && to_output.src_port < PORT_W'(NUM_ROOT_PORTS) &&
        arrive_kind[4:3] != TYPE_MSG_HI && arrive_kind != TYPE_CPL &&
        arrive_kind != TYPE_CPL_LOCKED &&
        !((arrive_format == FMT_3DW_DATA || arrive_format == FMT_4DW_DATA) &&
          arrive_kind == TYPE_MEM);

    assign leave_kind = tlp_type(from_input.data[lane]);
    assign leave_valid[lane] = from_input.sop[lane] && !from_input.uerr[lane] &&
        (leave_kind == TYPE_CPL || leave_kind == TYPE_CPL_LOCKED);
  end

  // grants of input p reach the crossbar as many cycles after the matching as the crossbar delays it
  logic [XBAR_SEL_DELAY-1:0]             grant_delay_q;
  logic [XBAR_SEL_DELAY-1:0][PORT_W-1:0] dest_delay_q;
  logic                                  grant_here;
  logic [        PORT_W-1:0]             grant_dest;

  always_comb begin
    grant_here = 1'b0;
    grant_dest = '0;
    for (int output_port = 0; output_port < NUM_PORTS; output_port++) begin
      if (xbar_cfg.sel_valid[output_port] && xbar_cfg.sel_src[output_port] == PORT_W'(PORT)) begin
        grant_here = 1'b1;
        grant_dest = PORT_W'(output_port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) grant_delay_q <= '0;
    else grant_delay_q <= {grant_delay_q[XBAR_SEL_DELAY-2:0], grant_here};
    dest_delay_q <= {dest_delay_q[XBAR_SEL_DELAY-2:0], grant_dest};
  end

  // entries are reserved with the header credits of the requests that start in granted cells
  assign rsv_first = credit.rsv_valid && !credit.rsv_need.cont && credit.rsv_need.cls == CLS_NP;
  assign rsv_second = credit.rsv_valid && credit.rsv_need_second.valid &&
      !credit.rsv_need_second.cont && credit.rsv_need_second.cls == CLS_NP;
  assign peer_rsv_valid = (rsv_first || rsv_second) && credit.rsv_src < PORT_W'(NUM_ROOT_PORTS);
  assign peer_rsv_count = (rsv_first ? ENTRY_COUNT_W'(credit.rsv_need.hdr) : '0) +
      (rsv_second ? ENTRY_COUNT_W'(credit.rsv_need_second.hdr) : '0);
  assign peer_ret_valid = rsv_ret_valid && rsv_ret_cls == CLS_NP &&
      rsv_ret_src < PORT_W'(NUM_ROOT_PORTS);

  logic [NUM_ROOT_PORTS-1:0] ido_cpl_en;

  for (genvar port = 0; port < NUM_ROOT_PORTS; port++) begin : g_ido
    assign ido_cpl_en[port] = route[port].ido_cpl_en;
  end

  wk_peer_table #(
      .PORT   (PORT),
      .ENTRIES(PEER_TABLE_ENTRIES),
      .AGE_W  (PEER_AGE_W)
  ) u_peer (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_valid    (enter_valid),
      .enter_hdr      (to_output.data),
      .enter_src      (to_output.src_port),
      .leave_valid    (leave_valid),
      .leave_hdr      (from_input.data),
      .drop_valid     (cpl_drop),
      .keep_valid     (cpl_keep),
      .verdict_hdr    (cpl_hdr),
      .keep_dest      (cpl_dest),
      .flushed_valid  (flushed_valid),
      .flushed_port   (flushed_port),
      .leave_start    (grant_delay_q[XBAR_SEL_DELAY-1]),
      .leave_dest     (dest_delay_q[XBAR_SEL_DELAY-1]),
      .leave_cell     (from_input.cell_valid),
      .leave_uerr     (from_input.uerr),
      .rsv_valid      (peer_rsv_valid),
      .rsv_count      (peer_rsv_count),
      .ret_valid      (peer_ret_valid),
      .ret_count      (ENTRY_COUNT_W'(rsv_ret_hdr)),
      .rsv_clear      (ledger.clear),
      .free           (peer_free),
      .tick           (time_tick),
      .age_limit      (peer_age_limit),
      .aged_valid     (aged_valid),
      .aged_requester (aged_requester),
      .aged_tag       (aged_tag),
      .requester_reset(requester_reset),
      .ido_cpl_en     (ido_cpl_en),
      .answer         (contain.answer_valid && contain.answer_port == PORT_W'(PORT)),
      .answer_done    (contain.answer_done[PORT]),
      .cpl_out        (answer_tlp),
      .answer_dropped (answer_dropped),
      .overflow       (peer_overflow)
  );

  // root-port inputs see the smaller of the partner's header credit and the free entries
  always_comb begin
    peer_credit.peer_np = credit.avail[CLS_NP];
    peer_credit.peer_np.hdr_inf = 1'b0;
    if (credit.avail[CLS_NP].hdr_inf || HDR_CREDIT_W'(peer_free) < credit.avail[CLS_NP].hdr) begin
      peer_credit.peer_np.hdr = HDR_CREDIT_W'(peer_free);
    end
  end

  // The answers enter input p only after its reinitialization, while the
  // ingress is closed, and the ingress keeps priority because it ignores ready.
  assign voq_tlp.valid     = ingress_tlp.valid || answer_tlp.valid;
  assign voq_tlp.data      = ingress_tlp.valid ? ingress_tlp.data : answer_tlp.data;
  assign voq_tlp.sop       = ingress_tlp.valid ? ingress_tlp.sop : answer_tlp.sop;
  assign voq_tlp.eop       = ingress_tlp.valid ? ingress_tlp.eop : answer_tlp.eop;
  assign voq_tlp.nbytes    = ingress_tlp.valid ? ingress_tlp.nbytes : answer_tlp.nbytes;
  assign voq_tlp.good      = ingress_tlp.valid ? ingress_tlp.good : answer_tlp.good;
  assign voq_tlp.nullify   = ingress_tlp.valid ? ingress_tlp.nullify : answer_tlp.nullify;
  assign voq_tlp.meta      = ingress_tlp.valid ? ingress_tlp.meta : answer_tlp.meta;
  assign ingress_tlp.ready = voq_tlp.ready;
  assign answer_tlp.ready  = voq_tlp.ready && !ingress_tlp.valid;
  assign answer_sent       = answer_tlp.valid && answer_tlp.ready;
  assign answered          = answer_sent || answer_dropped;

  assign dl_active         = cfg.dl_active;

  // The answers took no ingress credits, so the completion headers that they
  // free when they leave input p are kept from the ingress. Otherwise a link
  // that returns while answers are still queued would be offered them twice.
  localparam int DEBT_W = $clog2(PEER_TABLE_ENTRIES + 1);

  logic [      DEBT_W-1:0] debt_q;
  logic [HDR_CREDIT_W-1:0] kept;

  always_comb begin
    kept = '0;
    if (credit_ret.valid && credit_ret.cls == CLS_CPL) begin
      kept = (HDR_CREDIT_W'(debt_q) < credit_ret.hdr) ? HDR_CREDIT_W'(debt_q) : credit_ret.hdr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (contain.flush_valid && contain.flush_port == PORT_W'(PORT))) debt_q <= '0;
    else debt_q <= debt_q - DEBT_W'(kept) + DEBT_W'(answer_sent);
  end

  assign ingress_ret.valid = credit_ret.valid;
  assign ingress_ret.cls   = credit_ret.cls;
  assign ingress_ret.hdr   = credit_ret.hdr - kept;
  assign ingress_ret.data  = credit_ret.data;

  // one error report per port, only the ingress logs headers
  always_comb begin
    err.event_pulse = dll_err.event_pulse | ingress_err.event_pulse | egress_err.event_pulse;
    err.event_pulse[ERR_UNCORR_INTERNAL] = err.event_pulse[ERR_UNCORR_INTERNAL] || peer_overflow;
  end

  assign err.hdr_valid = ingress_err.hdr_valid;
  assign err.hdr       = ingress_err.hdr;

  // verilator lint_off UNUSEDSIGNAL
  // neither the data link layer nor the egress logs a header
  logic unused_hdr;
  assign unused_hdr = dll_err.hdr_valid || egress_err.hdr_valid || (|dll_err.hdr) ||
      (|egress_err.hdr);
  // verilator lint_on UNUSEDSIGNAL

endmodule
