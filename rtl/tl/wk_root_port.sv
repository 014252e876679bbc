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
    wk_reasm_ledger_if.ledger ledger,
    wk_port_cfg_if.port       cfg,
    wk_port_cfg_if.route      route     [NUM_ROOT_PORTS],
    wk_contain_if.unit        contain,

    // reports
    wk_err_if.src     err,
    wk_upset_if.src   upset,
    wk_scrub_if.ram   scrub,
    wk_discard_if.src discard,

    // port state toward containment
    input  logic flushing,
    output logic dl_active,

    // terminated messages
    output logic [3:0] intx,
    output logic       msg_dropped
);

  wk_tlp_if rx_tlp ();
  wk_tlp_if tx_tlp ();
  wk_fc_if fc ();
  wk_err_if dll_err ();
  wk_err_if ingress_err ();
  wk_err_if egress_err ();
  wk_discard_if dll_discard ();
  logic fc_init2;
  wk_discard_if egress_discard ();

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
      .discard     (dll_discard)
  );

  wk_tl_ingress #(
      .PORT(PORT)
  ) u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx_tlp),
      .tlp_out    (voq_tlp),
      .fc         (fc),
      .credit_ret (credit_ret),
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
      .clk         (clk),
      .rst_n       (rst_n),
      .tlp_in      (reasm_tlp),
      .tlp_out     (tx_tlp),
      .fc          (fc),
      .credit      (credit),
      .cfg         (route[PORT]),
      .ledger      (ledger),
      .contain     (contain),
      .err         (egress_err),
      .discard     (egress_discard),
      .discard_hold(dll_discard.valid)
  );

  assign dl_active       = cfg.dl_active;

  // replay discards first, the egress holds its counts meanwhile
  assign discard.valid   = dll_discard.valid || egress_discard.valid;
  assign discard.port    = dll_discard.valid ? dll_discard.port : egress_discard.port;
  assign discard.kind    = dll_discard.valid ? dll_discard.kind : egress_discard.kind;

  // one error report per port, only the ingress logs headers
  assign err.event_pulse = dll_err.event_pulse | ingress_err.event_pulse | egress_err.event_pulse;
  assign err.hdr_valid   = ingress_err.hdr_valid;
  assign err.hdr         = ingress_err.hdr;

  // verilator lint_off UNUSEDSIGNAL
  // neither the data link layer nor the egress logs a header
  logic unused_hdr;
  assign unused_hdr = dll_err.hdr_valid || egress_err.hdr_valid || (|dll_err.hdr) ||
      (|egress_err.hdr);
  // verilator lint_on UNUSEDSIGNAL

endmodule
