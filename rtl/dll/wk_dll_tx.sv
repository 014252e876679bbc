module wk_dll_tx
  import wk_pkg::*;
  import wk_dll_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // link state
    input logic abandon,
    input logic acknak_enable,
    input logic tlp_enable,

    // ack or nak due at the receiver
    input  logic             ack_due,
    input  logic             nak_due,
    input  logic [SEQ_W-1:0] ack_seq,
    output logic             acknak_sent,

    // flow-control dllp
    input  logic        fc_valid,
    input  logic [31:0] fc_dllp,
    output logic        fc_taken,

    // new tlp packet beats from the framer
    input  logic                new_valid,
    input  logic [  BEAT_W-1:0] new_data,
    input  logic                new_sop,
    input  logic                new_eop,
    input  logic [NBYTES_W-1:0] new_nbytes,
    input  logic                new_nullify,
    output logic                new_take,
    output logic                new_underrun,

    // replayed tlp packet beats from the replay buffer
    input  logic                replay_valid,
    input  logic [  BEAT_W-1:0] replay_data,
    input  logic                replay_sop,
    input  logic                replay_eop,
    input  logic [NBYTES_W-1:0] replay_nbytes,
    input  logic                replay_nullify,
    output logic                replay_take,
    output logic                tlp_sent,

    // transmit beats toward the physical layer
    output logic                   tx_valid,
    input  logic                   tx_ready,
    output logic    [  BEAT_W-1:0] tx_data,
    output logic                   tx_sop,
    output logic                   tx_eop,
    output wk_pkt_e                tx_type,
    output logic    [NBYTES_W-1:0] tx_nbytes,
    output logic                   tx_nullify
);

  logic        out_free;
  logic        in_tlp_q;
  logic        from_new_q;
  logic        between;
  logic        send_acknak;
  logic        send_fc;
  logic        send_new;
  logic        send_replay;
  logic        close_early;
  logic [31:0] acknak_dllp;
  logic [31:0] dllp;
  logic [15:0] dllp_crc;

  assign out_free = !tx_valid || tx_ready;
  assign between = out_free && !in_tlp_q && !abandon;

  // ack or nak, then flow control, then tlps, and dllps only between packets
  assign send_acknak = between && acknak_enable && (ack_due || nak_due);
  assign send_fc = between && !send_acknak && fc_valid;

  // A tlp the framer has begun goes ahead of a replay. No new tlp is started
  // while a replay runs, so at most one goes ahead.
  assign send_new = out_free && !abandon && tlp_enable && new_valid &&
      (in_tlp_q ? from_new_q : (!send_acknak && !send_fc && new_sop));
  assign send_replay = out_free && !abandon && tlp_enable && replay_valid &&
      (in_tlp_q ? !from_new_q : (!send_acknak && !send_fc && !(new_valid && new_sop) && replay_sop));

  // A gap of the egress inside a new tlp ends it nullified, because the
  // physical layer cannot idle inside a packet.
  assign close_early = out_free && !abandon && tlp_enable && in_tlp_q && from_new_q && !new_valid;

  assign acknak_sent = send_acknak;
  assign fc_taken = send_fc;
  assign new_take = send_new;
  assign new_underrun = close_early;
  assign replay_take = send_replay;
  assign tlp_sent = (send_new && new_eop && !new_nullify) ||
      (send_replay && replay_eop && !replay_nullify);

  assign acknak_dllp = {ack_seq[7:0], 4'h0, ack_seq[11:8], 8'h00, nak_due ? DLLP_NAK : DLLP_ACK};
  assign dllp = send_acknak ? acknak_dllp : fc_dllp;

  wk_crc16_dllp u_crc (
      .data(dllp),
      .crc (dllp_crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abandon) begin
      tx_valid   <= 1'b0;
      in_tlp_q   <= 1'b0;
      from_new_q <= 1'b0;
    end else begin
      if (tx_ready) tx_valid <= 1'b0;
      if (send_acknak || send_fc || send_new || send_replay || close_early) tx_valid <= 1'b1;
      if (send_new) begin
        in_tlp_q   <= !new_eop;
        from_new_q <= 1'b1;
      end
      if (send_replay) begin
        in_tlp_q   <= !replay_eop;
        from_new_q <= 1'b0;
      end
      if (close_early) in_tlp_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_new) begin
      tx_data    <= new_data;
      tx_sop     <= new_sop;
      tx_eop     <= new_eop;
      tx_type    <= PKT_TLP;
      tx_nbytes  <= new_nbytes;
      tx_nullify <= new_nullify;
    end else if (send_replay) begin
      tx_data    <= replay_data;
      tx_sop     <= replay_sop;
      tx_eop     <= replay_eop;
      tx_type    <= PKT_TLP;
      tx_nbytes  <= replay_nbytes;
      tx_nullify <= replay_nullify;
    end else if (close_early) begin
      tx_data    <= '0;
      tx_sop     <= 1'b0;
      tx_eop     <= 1'b1;
      tx_type    <= PKT_TLP;
      tx_nbytes  <= NBYTES_W'(BEAT_BYTES);
      tx_nullify <= 1'b1;
    end else if (send_acknak || send_fc) begin
      tx_data    <= {{(BEAT_W - 48) {1'b0}}, dllp_crc, dllp};
      tx_sop     <= 1'b1;
      tx_eop     <= 1'b1;
      tx_type    <= PKT_DLLP;
      tx_nbytes  <= NBYTES_W'(DLLP_BYTES);
      tx_nullify <= 1'b0;
    end
  end

endmodule
