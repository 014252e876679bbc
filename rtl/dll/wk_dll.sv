module wk_dll
  import wk_pkg::*;
  import wk_reg_pkg::*;
  import wk_dll_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // link boundary of one root port
    input  logic      link_up,
    input  wk_rate_e  link_rate,
    input  wk_width_e link_width,
    output logic      link_disable,
    output logic      link_retrain,
    output logic      fc_init2,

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

    // transaction layer
    wk_tlp_if.src       rx_tlp,
    wk_tlp_if.dst       tx_tlp,
    wk_fc_if.dll        fc,
    wk_port_cfg_if.port cfg,

    // port state from containment
    input logic contained,
    input logic flushing,

    // reports
    wk_err_if.src         err,
    wk_upset_if.src       upset,
    wk_scrub_if.ram       scrub,
    wk_discard_if.src     discard,
    wk_replay_drop_if.src replay_drop
);

  localparam int NUM_RATES = 3;
  localparam int NUM_WIDTHS = 3;
  localparam int NUM_MPS = 3;
  localparam int REPLAY_EXTRA = 128;

  typedef logic [NUM_RATES-1:0][NUM_WIDTHS-1:0][NUM_MPS-1:0][LIMIT_W-1:0] limit_table_t;

  function automatic limit_table_t ack_limits();
    limit_table_t table_value;
    for (int r = 0; r < NUM_RATES; r++) begin
      for (int w = 0; w < NUM_WIDTHS; w++) begin
        for (int m = 0; m < NUM_MPS; m++) begin
          table_value[r][w][m] =
              LIMIT_W'(ack_limit_of(wk_rate_e'(r), wk_width_e'(w), wk_mps_e'(m)));
        end
      end
    end
    return table_value;
  endfunction

  localparam limit_table_t ACK_LIMITS = ack_limits();

  // limits follow rate, width and mps
  logic      [LIMIT_W-1:0] ack_limit_q;
  logic      [LIMIT_W-1:0] replay_limit_q;
  logic      [LIMIT_W-1:0] ack_limit;
  wk_rate_e                rate;
  wk_width_e               width;
  wk_mps_e                 mps;

  // reserved encodings fall back to the slowest setting, so limits only grow
  assign rate  = link_rate == RATE_GEN1 || link_rate == RATE_GEN2 || link_rate == RATE_GEN3 ?
      link_rate : RATE_GEN1;
  assign width = link_width == WIDTH_X1 || link_width == WIDTH_X2 || link_width == WIDTH_X4 ?
      link_width : WIDTH_X1;
  assign mps = cfg.mps == MPS_128 || cfg.mps == MPS_256 || cfg.mps == MPS_512 ? cfg.mps : MPS_512;
  assign ack_limit = ACK_LIMITS[rate][width][mps];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_limit_q <= ACK_LIMITS[RATE_GEN1][WIDTH_X1][MPS_512];
      replay_limit_q <= LIMIT_W'(3 * int'(ACK_LIMITS[RATE_GEN1][WIDTH_X1][MPS_512]) + REPLAY_EXTRA);
    end else begin
      ack_limit_q    <= ack_limit;
      replay_limit_q <= (ack_limit << 1) + ack_limit + LIMIT_W'(REPLAY_EXTRA);
    end
  end

  // The link partner sees nothing of a block reset and would stay in DL_Active, ignoring InitFC.
  // link_disable is high in reset and for LINK_RESET_CYCLES after it, so the link goes down and a
  // packet cut off by the reset is abandoned the way the link boundary allows.
  localparam int RESET_HOLD_W = $clog2(LINK_RESET_CYCLES + 1);

  logic [RESET_HOLD_W-1:0] reset_hold_q;
  logic                    reset_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_hold_q <= RESET_HOLD_W'(LINK_RESET_CYCLES);
    else if (reset_hold) reset_hold_q <= reset_hold_q - 1'b1;
  end

  assign reset_hold = reset_hold_q != '0;

  // link state
  wk_dl_state_e                     state;
  logic                             port_off;
  logic                             link_reset;
  logic                             init_done;
  logic                             surprise_down;
  logic                             fc_rx_valid;
  wk_fc_kind_e                      fc_rx_kind;
  wk_class_e                        fc_rx_cls;
  logic         [ HDR_CREDIT_W-1:0] fc_rx_hdr;
  logic         [DATA_CREDIT_W-1:0] fc_rx_data;
  logic                             tlp_accepted;
  logic                             fc_dllp_valid;
  logic         [             31:0] fc_dllp;
  logic                             fc_dllp_taken;

  assign port_off   = contained || cfg.hot_reset || cfg.link_disable || reset_hold;
  assign link_reset = state == DL_INACTIVE;

  wk_dll_fc u_fc (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link_up),
      .port_off     (port_off),
      .flushing     (flushing),
      .init_done    (init_done),
      .link_disable (link_disable),
      .state        (state),
      .surprise_down(surprise_down),
      .fc_valid     (fc_rx_valid),
      .fc_kind      (fc_rx_kind),
      .fc_cls       (fc_rx_cls),
      .fc_hdr       (fc_rx_hdr),
      .fc_data      (fc_rx_data),
      .tlp_accepted (tlp_accepted),
      .fc           (fc),
      .dllp_valid   (fc_dllp_valid),
      .dllp         (fc_dllp),
      .dllp_taken   (fc_dllp_taken)
  );

  // receive
  logic             acknak_valid;
  logic             acknak_nak;
  logic [SEQ_W-1:0] acknak_seq;
  logic             ack_due;
  logic             nak_due;
  logic [SEQ_W-1:0] ack_seq;
  logic             acknak_sent;
  logic             bad_tlp;
  logic             bad_dllp;
  logic             nrs_disagree;

  wk_dll_rx u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_reset  (link_reset),
      .tlp_enable  (state == DL_FC_INIT2 || state == DL_ACTIVE),
      .dllp_enable (!link_reset),
      .ack_limit   (ack_limit_q),
      .rx_valid    (rx_valid),
      .rx_data     (rx_data),
      .rx_sop      (rx_sop),
      .rx_eop      (rx_eop),
      .rx_type     (rx_type),
      .rx_nbytes   (rx_nbytes),
      .tlp_out     (rx_tlp),
      .acknak_valid(acknak_valid),
      .acknak_nak  (acknak_nak),
      .acknak_seq  (acknak_seq),
      .fc_valid    (fc_rx_valid),
      .fc_kind     (fc_rx_kind),
      .fc_cls      (fc_rx_cls),
      .fc_hdr      (fc_rx_hdr),
      .fc_data     (fc_rx_data),
      .tlp_accepted(tlp_accepted),
      .ack_due     (ack_due),
      .nak_due     (nak_due),
      .ack_seq     (ack_seq),
      .acknak_sent (acknak_sent),
      .bad_tlp     (bad_tlp),
      .bad_dllp    (bad_dllp),
      .nrs_disagree(nrs_disagree)
  );

  // framing of new tlps, sent and written into the replay buffer together
  logic                      start_ok;
  logic [   WORD_ADDR_W-1:0] start_word;
  logic [         SEQ_W-1:0] next_transmit_seq;
  logic                      commit_valid;
  logic [PACKET_BYTES_W-1:0] commit_bytes;
  logic                      wr_valid;
  logic                      wr_ready;
  logic [   WORD_ADDR_W-1:0] wr_addr;
  logic [        WORD_W-1:0] wr_data;
  logic                      wr_last;
  logic                      new_valid;
  logic [        BEAT_W-1:0] new_data;
  logic                      new_sop;
  logic                      new_eop;
  logic [      NBYTES_W-1:0] new_nbytes;
  logic                      new_nullify;
  logic                      new_take;
  logic                      new_underrun;

  logic                      frame_busy;

  wk_dll_frame u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .tlp_in           (tx_tlp),
      .start_ok         (start_ok),
      .start_word       (start_word),
      .next_transmit_seq(next_transmit_seq),
      .commit_valid     (commit_valid),
      .commit_bytes     (commit_bytes),
      .new_valid        (new_valid),
      .new_data         (new_data),
      .new_sop          (new_sop),
      .new_eop          (new_eop),
      .new_nbytes       (new_nbytes),
      .new_nullify      (new_nullify),
      .new_take         (new_take),
      .new_underrun     (new_underrun),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .wr_last          (wr_last),
      .busy             (frame_busy)
  );

  // replay buffer and sequence state
  logic                replay_valid;
  logic [  BEAT_W-1:0] replay_data;
  logic                replay_sop;
  logic                replay_eop;
  logic [NBYTES_W-1:0] replay_nbytes;
  logic                replay_nullify;
  logic                replay_take;
  logic                tlp_sent;
  logic                halted;
  logic                replay_retrain;
  logic                err_dl_protocol;
  logic                err_replay_timeout;
  logic                err_replay_rollover;
  logic                err_corr_internal;
  logic                err_uncorr_internal;
  logic                replay_discard_uncorr;
  logic                nts_disagree;
  logic                ackd_disagree;

  wk_dll_replay u_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_reset         (link_reset),
      .dl_active          (state == DL_ACTIVE),
      .replay_limit       (replay_limit_q),
      .init_done          (init_done),
      .acknak_valid       (acknak_valid),
      .acknak_nak         (acknak_nak),
      .acknak_seq         (acknak_seq),
      .start_ok           (start_ok),
      .start_word         (start_word),
      .next_transmit_seq  (next_transmit_seq),
      .commit_valid       (commit_valid),
      .commit_bytes       (commit_bytes),
      .wr_valid           (wr_valid),
      .wr_ready           (wr_ready),
      .wr_addr            (wr_addr),
      .wr_data            (wr_data),
      .wr_last            (wr_last),
      .frame_busy         (frame_busy),
      .tlp_valid          (replay_valid),
      .tlp_data           (replay_data),
      .tlp_sop            (replay_sop),
      .tlp_eop            (replay_eop),
      .tlp_nbytes         (replay_nbytes),
      .tlp_nullify        (replay_nullify),
      .tlp_take           (replay_take),
      .tlp_sent           (tlp_sent),
      .scrub              (scrub),
      .halted             (halted),
      .retrain            (replay_retrain),
      .err_dl_protocol    (err_dl_protocol),
      .err_replay_timeout (err_replay_timeout),
      .err_replay_rollover(err_replay_rollover),
      .err_corr_internal  (err_corr_internal),
      .err_uncorr_internal(err_uncorr_internal),
      .discard_uncorr     (replay_discard_uncorr),
      .drop_valid         (replay_drop.valid),
      .drop_count         (replay_drop.count),
      .nts_disagree       (nts_disagree),
      .ackd_disagree      (ackd_disagree)
  );

  // transmit
  wk_dll_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .abandon       (link_reset),
      .acknak_enable (state == DL_FC_INIT2 || state == DL_ACTIVE),
      .tlp_enable    (state == DL_ACTIVE && !halted),
      .ack_due       (ack_due),
      .nak_due       (nak_due),
      .ack_seq       (ack_seq),
      .acknak_sent   (acknak_sent),
      .fc_valid      (fc_dllp_valid),
      .fc_dllp       (fc_dllp),
      .fc_taken      (fc_dllp_taken),
      .new_valid     (new_valid),
      .new_data      (new_data),
      .new_sop       (new_sop),
      .new_eop       (new_eop),
      .new_nbytes    (new_nbytes),
      .new_nullify   (new_nullify),
      .new_take      (new_take),
      .new_underrun  (new_underrun),
      .replay_valid  (replay_valid),
      .replay_data   (replay_data),
      .replay_sop    (replay_sop),
      .replay_eop    (replay_eop),
      .replay_nbytes (replay_nbytes),
      .replay_nullify(replay_nullify),
      .replay_take   (replay_take),
      .tlp_sent      (tlp_sent),
      .tx_valid      (tx_valid),
      .tx_ready      (tx_ready),
      .tx_data       (tx_data),
      .tx_sop        (tx_sop),
      .tx_eop        (tx_eop),
      .tx_type       (tx_type),
      .tx_nbytes     (tx_nbytes),
      .tx_nullify    (tx_nullify)
  );

  // link controls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_disable <= 1'b1;
      link_retrain <= 1'b0;
    end else begin
      link_disable <= port_off;
      link_retrain <= (cfg.retrain || replay_retrain) && link_up;
    end
  end

  // a tlp received in fc_init2 is passed on, and its good lcrc can be what ends fc_init2
  assign fc_init2      = state == DL_FC_INIT2;

  // status toward the configuration space
  assign cfg.link_up   = link_up;
  assign cfg.dl_active = state == DL_ACTIVE;
  assign cfg.rate      = link_rate;
  assign cfg.width     = link_width;
  assign cfg.training  = !link_up && !link_disable;

  // errors, upsets and discards
  logic [NUM_UPSET_GROUPS-1:0] disagree;

  always_comb begin
    disagree                          = '0;
    disagree[UPSET_NEXT_TRANSMIT_SEQ] = nts_disagree;
    disagree[UPSET_ACKD_SEQ]          = ackd_disagree;
    disagree[UPSET_NEXT_RCV_SEQ]      = nrs_disagree;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.event_pulse <= '0;
      upset.disagree  <= '0;
    end else begin
      err.event_pulse                      <= '0;
      err.event_pulse[ERR_BAD_TLP]         <= bad_tlp;
      err.event_pulse[ERR_BAD_DLLP]        <= bad_dllp;
      err.event_pulse[ERR_REPLAY_ROLLOVER] <= err_replay_rollover;
      err.event_pulse[ERR_REPLAY_TIMEOUT]  <= err_replay_timeout;
      err.event_pulse[ERR_CORR_INTERNAL]   <= err_corr_internal || disagree != '0;
      err.event_pulse[ERR_DL_PROTOCOL]     <= err_dl_protocol;
      err.event_pulse[ERR_SURPRISE_DOWN]   <= surprise_down;
      err.event_pulse[ERR_UNCORR_INTERNAL] <= err_uncorr_internal;
      upset.disagree                       <= disagree;
    end
  end

  assign err.hdr_valid = 1'b0;
  assign err.hdr       = '0;

  assign discard.valid = replay_discard_uncorr;
  assign discard.port  = PORT_W'(PORT);
  assign discard.kind  = DISCARD_UNCORR;

endmodule
