module wk_contain
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int NUM_DISCARD_SRC = 1
) (
    input logic clk,
    input logic rst_n,

    // errors of root ports 0 to 7, and of the host port at index 8
    wk_err_if.dst              err        [      NUM_PORTS],
    wk_discard_if.dst          discard    [NUM_DISCARD_SRC],
    wk_replay_drop_if.dst      replay_drop[ NUM_ROOT_PORTS],
    wk_contain_if.ctrl         contain,
    wk_contain_stat_if.contain stat,
    wk_upset_if.src            upset      [ NUM_ROOT_PORTS],

    // link state and credit stalls, one row per input
    input logic [NUM_ROOT_PORTS-1:0]                     link_up,
    input logic [NUM_ROOT_PORTS-1:0]                     dl_active,
    input logic [     NUM_PORTS-1:0][NUM_ROOT_PORTS-1:0] stall_event,

    // the data link layer stays in DL_Inactive while its port reset flush is due
    output logic [NUM_ROOT_PORTS-1:0] flushing
);

  logic [NUM_ROOT_PORTS-1:0]               contain_req;
  logic [NUM_ROOT_PORTS-1:0][REASON_W-1:0] contain_reason;
  logic [NUM_ROOT_PORTS-1:0]               contained;
  logic [NUM_ROOT_PORTS-1:0]               disagree;
  logic [NUM_ROOT_PORTS-1:0]               disagree_q;
  logic [NUM_ROOT_PORTS-1:0]               stalled;
  logic [NUM_ROOT_PORTS-1:0]               held;

  // errors of each root port
  always_comb begin
    stalled = '0;
    for (int i = 0; i < NUM_PORTS; i++) stalled |= stall_event[i];
  end

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_err
    logic [NUM_ERR-1:0] events;

    // an upset of the contained state is a corrected internal error of its port
    always_comb begin
      events                    = err[p].event_pulse;
      events[ERR_CREDIT_STALL]  = events[ERR_CREDIT_STALL] || stalled[p];
      events[ERR_CORR_INTERNAL] = events[ERR_CORR_INTERNAL] || disagree_q[p];
    end

    wk_contain_err u_err (
        .clk           (clk),
        .rst_n         (rst_n),
        .event_pulse   (events),
        .hdr_valid     (err[p].hdr_valid),
        .hdr           (err[p].hdr),
        .err_mask      (stat.err_mask[p]),
        .err_severity  (stat.err_severity[p]),
        .err_contain_en(stat.err_contain_en[p]),
        .report_en     (stat.report_en[p]),
        .root_en       (stat.root_en[p]),
        .status_clear  (stat.err_status_clear[p]),
        .log_clear     (stat.hdr_log_clear[p]),
        .status        (stat.err_status[p]),
        .log_first     (stat.log_first[p]),
        .log_has_header(stat.log_has_header[p]),
        .log_valid     (stat.log_valid[p]),
        .log_header    (stat.log_header[p]),
        .devsta_set    (stat.devsta_set[p]),
        .port_error    (stat.port_error[p]),
        .contain_req   (contain_req[p]),
        .contain_reason(contain_reason[p])
    );

    assign upset[p].disagree = NUM_UPSET_GROUPS'(disagree_q[p]) << UPSET_CONTAIN;
  end

  // the host port has no containment, only its memory errors are reported
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disagree_q      <= '0;
      stat.host_error <= 1'b0;
    end else begin
      disagree_q      <= disagree;
      stat.host_error <= err[HOST_PORT].event_pulse[ERR_UNCORR_INTERNAL];
    end
  end

  // containment and port reset sequences
  wk_contain_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .contain_req   (contain_req),
      .contain_reason(contain_reason),
      .trigger       (stat.trigger),
      .release_port  (stat.release_port),
      .link_up       (link_up),
      .hot_reset     (stat.hot_reset),
      .contained     (contained),
      .disagree      (disagree),
      .seq_active    (stat.seq_active),
      .step          (stat.step),
      .reason        (stat.reason),
      .forced        (stat.forced),
      .incomplete    (stat.incomplete),
      .flushing      (flushing),
      .held          (held),
      .port_contained(stat.port_contained),
      .flush_valid   (contain.flush_valid),
      .flush_port    (contain.flush_port),
      .flush_done    (contain.flush_done),
      .reasm_valid   (contain.reasm_valid),
      .reasm_port    (contain.reasm_port),
      .reasm_force   (contain.reasm_force),
      .reasm_done    (contain.reasm_done),
      .tags_valid    (contain.tags_valid),
      .tags_port     (contain.tags_port),
      .tags_done     (contain.tags_done),
      .answer_valid  (contain.answer_valid),
      .answer_port   (contain.answer_port),
      .answer_done   (contain.answer_done),
      .msi_req       (stat.msi_req),
      .msi_port      (stat.msi_port),
      .msi_done      (stat.msi_done)
  );

  assign stat.contained    = contained;
  assign contain.contained = contained;
  assign contain.blocked   = {1'b0, contained | ~dl_active | flushing};
  assign contain.held      = {1'b0, held};

  // discard counters
  wk_contain_count #(
      .NUM_SRC(NUM_DISCARD_SRC)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .discard    (discard),
      .replay_drop(replay_drop),
      .clear      (stat.count_clear),
      .count      (stat.count)
  );

endmodule
