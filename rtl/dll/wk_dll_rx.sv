module wk_dll_rx
  import wk_pkg::*;
  import wk_dll_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // link state
    input logic               link_reset,
    input logic               tlp_enable,
    input logic               dllp_enable,
    input logic [LIMIT_W-1:0] ack_limit,

    // receive beats from the physical layer
    input logic                   rx_valid,
    input logic    [  BEAT_W-1:0] rx_data,
    input logic                   rx_sop,
    input logic                   rx_eop,
    input wk_pkt_e                rx_type,
    input logic    [NBYTES_W-1:0] rx_nbytes,

    // cut-through tlp stream toward the ingress
    wk_tlp_if.src tlp_out,

    // received dllps
    output logic                            acknak_valid,
    output logic                            acknak_nak,
    output logic        [        SEQ_W-1:0] acknak_seq,
    output logic                            fc_valid,
    output wk_fc_kind_e                     fc_kind,
    output wk_class_e                       fc_cls,
    output logic        [ HDR_CREDIT_W-1:0] fc_hdr,
    output logic        [DATA_CREDIT_W-1:0] fc_data,
    output logic                            tlp_accepted,

    // ack and nak toward the transmitter
    output logic             ack_due,
    output logic             nak_due,
    output logic [SEQ_W-1:0] ack_seq,
    input  logic             acknak_sent,

    // errors and the triplicated receive sequence number
    output logic bad_tlp,
    output logic bad_dllp,
    output logic nrs_disagree
);

  localparam logic [31:0] LCRC_RESIDUE = 32'h2144_DF1C;
  localparam logic [31:0] LCRC_NULLIFIED = 32'hFFFF_FFFF;
  localparam int MIN_PACKET_BYTES = 18;
  localparam int SHIFT_BYTES = 2;
  localparam int SHIFT_W = 8 * SHIFT_BYTES;

  logic [SEQ_W-1:0] next_rcv_seq;
  logic             nrs_we;
  logic [SEQ_W-1:0] nrs_next;

  // stage 0, the link beat feeds the lcrc
  logic             tlp_beat;
  logic             dllp_beat;
  logic [     31:0] crc;
  logic             crc_valid;

  assign tlp_beat  = rx_valid && tlp_enable && rx_type == PKT_TLP;
  assign dllp_beat = rx_valid && dllp_enable && rx_type == PKT_DLLP;

  wk_lcrc_beat u_lcrc (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (rx_sop),
      .valid    (tlp_beat),
      .data     (rx_data),
      .nbytes   (rx_eop ? rx_nbytes : NBYTES_W'(BEAT_BYTES)),
      .crc      (crc),
      .crc_valid(crc_valid)
  );

  // stage 0, packet state as each link beat arrives
  logic open_q;
  logic first_q;
  logic continues;
  logic short_end;
  logic early;
  logic cut_start;
  logic cut;

  assign continues = tlp_beat && !rx_sop && open_q;
  assign short_end = rx_eop && int'(rx_nbytes) <= 4 + SHIFT_BYTES;
  assign cut_start = open_q && rx_sop && (tlp_beat || dllp_beat);
  assign cut = cut_start || (open_q && !tlp_enable);

  // Every output beat but the last leaves as soon as the link beat that completes
  // it arrives. Only the last waits for the lcrc, so the verdict is two cycles
  // behind the link however many bytes the last packet beat carries.
  assign early = continues && !short_end;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      open_q  <= 1'b0;
      first_q <= 1'b0;
    end else begin
      if (tlp_beat) begin
        open_q  <= !rx_eop && (rx_sop || open_q);
        first_q <= rx_sop;
      end else if (cut) begin
        open_q <= 1'b0;
      end
    end
  end

  // stage 1 registers
  logic                    in_valid_q;
  logic [      BEAT_W-1:0] in_data_q;
  logic                    in_sop_q;
  logic                    in_eop_q;
  logic                    in_cont_q;
  logic [    NBYTES_W-1:0] in_nbytes_q;
  logic                    cut_q;
  logic [BEAT_W-1:SHIFT_W] prev_q;
  logic [       SEQ_W-1:0] seq_q;
  logic [             1:0] beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      in_valid_q <= 1'b0;
      cut_q      <= 1'b0;
      beats_q    <= '0;
    end else begin
      in_valid_q <= tlp_beat;
      cut_q      <= cut_start;
      if (tlp_beat) beats_q <= rx_sop ? 2'd1 : (beats_q == 2'd3 ? beats_q : beats_q + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (tlp_beat) begin
      in_data_q   <= rx_data;
      in_sop_q    <= rx_sop;
      in_eop_q    <= rx_eop;
      in_cont_q   <= continues;
      in_nbytes_q <= rx_nbytes;
      if (rx_sop) seq_q <= {rx_data[3:0], rx_data[15:8]};
    end
    if (in_valid_q) prev_q <= in_data_q[BEAT_W-1:SHIFT_W];
  end

  // verdict on the last beat
  logic             runt;
  logic             crc_good;
  logic             crc_nullified;
  logic [SEQ_W-1:0] seq_behind;
  logic             seq_match;
  logic             duplicate;
  logic             verdict;
  logic             accept;
  logic             packet_end;
  logic             extra_end;
  logic             out_open;
  logic             out_open_q;

  // beats_q includes the last beat, so a packet of 18 bytes has two beats and 2 bytes in the last
  assign runt = beats_q < 2'd2 ||
      (beats_q == 2'd2 && int'(in_nbytes_q) < MIN_PACKET_BYTES - BEAT_BYTES);
  assign crc_good = crc_valid && crc == LCRC_RESIDUE;
  assign crc_nullified = crc_valid && crc == LCRC_NULLIFIED;
  assign seq_behind = next_rcv_seq - seq_q;
  assign seq_match = seq_behind == '0;
  assign duplicate = seq_behind != '0 && int'(seq_behind) <= MAX_UNACKED;

  assign packet_end = in_valid_q && in_eop_q && (in_sop_q || in_cont_q);
  assign verdict = packet_end && !runt && crc_good;
  assign accept = verdict && seq_match;
  assign extra_end = !in_sop_q && int'(in_nbytes_q) > 4 + SHIFT_BYTES;
  assign out_open = tlp_out.valid ? !tlp_out.eop : out_open_q;

  // realigned stream, one cycle behind the link and two for the last beat
  logic                out_valid_q;
  logic [  BEAT_W-1:0] out_data_q;
  logic                out_sop_q;
  logic                out_eop_q;
  logic [NBYTES_W-1:0] out_nbytes_q;
  logic                out_good_q;
  logic                last_out;

  // A tlp already open toward the ingress is always closed, also when the link
  // leaves DL_Active under it, so the closing beat is kept out of the link reset.
  assign last_out = packet_end && !in_sop_q && (tlp_enable || out_open);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_open_q  <= 1'b0;
    end else begin
      out_valid_q <= last_out || early || (cut && out_open);
      out_open_q  <= out_open;
    end
  end

  always_ff @(posedge clk) begin
    out_good_q <= 1'b0;
    if (last_out) begin
      out_data_q   <= extra_end ? {{SHIFT_W{1'b0}}, in_data_q[BEAT_W-1:SHIFT_W]} :
          {in_data_q[SHIFT_W-1:0], prev_q};
      out_sop_q <= !extra_end && beats_q == 2'd2;
      out_eop_q <= 1'b1;
      out_nbytes_q <= extra_end ? NBYTES_W'(int'(in_nbytes_q) - 4 - SHIFT_BYTES) :
          NBYTES_W'(int'(in_nbytes_q) + BEAT_BYTES - 4 - SHIFT_BYTES);
      out_good_q <= accept && tlp_enable;
    end else if (early) begin
      out_data_q   <= {rx_data[SHIFT_W-1:0], in_data_q[BEAT_W-1:SHIFT_W]};
      out_sop_q    <= first_q;
      out_eop_q    <= 1'b0;
      out_nbytes_q <= NBYTES_W'(BEAT_BYTES);
    end else if (cut) begin
      out_sop_q    <= 1'b0;
      out_eop_q    <= 1'b1;
      out_nbytes_q <= NBYTES_W'(BEAT_BYTES);
    end
  end

  assign tlp_out.valid   = out_valid_q;
  assign tlp_out.data    = out_data_q;
  assign tlp_out.sop     = out_sop_q;
  assign tlp_out.eop     = out_eop_q;
  assign tlp_out.nbytes  = out_nbytes_q;
  assign tlp_out.good    = out_good_q;
  assign tlp_out.nullify = 1'b0;
  assign tlp_out.meta    = '0;

  // next receive sequence number
  assign nrs_we          = link_reset || accept;
  assign nrs_next        = link_reset ? '0 : next_rcv_seq + 1'b1;

  wk_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE('0)
  ) u_next_rcv_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (nrs_we),
      .d       (nrs_next),
      .q       (next_rcv_seq),
      .disagree(nrs_disagree)
  );

  // ack and nak scheduling
  logic               bad_packet;
  logic               nak_scheduled_q;
  logic               ack_pending_q;
  logic [LIMIT_W-1:0] ack_timer_q;

  assign bad_packet = (packet_end && !crc_nullified && (runt || !crc_good ||
      (!seq_match && !duplicate))) || cut_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      nak_scheduled_q <= 1'b0;
      ack_pending_q   <= 1'b0;
      ack_timer_q     <= '0;
      ack_due         <= 1'b0;
      nak_due         <= 1'b0;
    end else begin
      if (acknak_sent) begin
        ack_due       <= 1'b0;
        nak_due       <= 1'b0;
        ack_pending_q <= 1'b0;
      end

      if (ack_pending_q && !ack_due && !nak_due) begin
        ack_timer_q <= ack_timer_q + 1'b1;
        if (ack_timer_q >= ack_limit) ack_due <= 1'b1;
      end

      if (accept) begin
        nak_scheduled_q <= 1'b0;
        if (!ack_pending_q || acknak_sent) begin
          ack_pending_q <= 1'b1;
          ack_timer_q   <= '0;
        end
      end else if (verdict && duplicate && !nak_due) begin
        ack_due <= 1'b1;
      end else if (bad_packet && !nak_scheduled_q) begin
        nak_scheduled_q <= 1'b1;
        nak_due         <= 1'b1;
        ack_due         <= 1'b0;
        ack_pending_q   <= 1'b0;
      end
    end
  end

  assign ack_seq = next_rcv_seq - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_tlp      <= 1'b0;
      tlp_accepted <= 1'b0;
    end else begin
      bad_tlp      <= bad_packet && !link_reset;
      tlp_accepted <= accept && !link_reset;
    end
  end

  // dllp decode, one stage for the crc and one for the fields
  logic        dllp_valid_q;
  logic        dllp_shape_q;
  logic [31:0] dllp_q;
  logic [15:0] dllp_crc_q;
  logic [15:0] dllp_crc;
  logic        dllp_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      dllp_valid_q <= 1'b0;
      dllp_open_q  <= 1'b0;
    end else begin
      dllp_valid_q <= dllp_beat && (rx_eop || (rx_sop && dllp_open_q));
      if (dllp_beat) dllp_open_q <= !rx_eop;
      else if (tlp_beat && rx_sop) dllp_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dllp_beat) begin
      dllp_shape_q <= rx_sop && rx_eop && rx_nbytes == NBYTES_W'(DLLP_BYTES) && !dllp_open_q;
      dllp_q       <= rx_data[31:0];
      dllp_crc_q   <= rx_data[47:32];
    end
  end

  wk_crc16_dllp u_dllp_crc (
      .data(dllp_q),
      .crc (dllp_crc)
  );

  logic       dllp_good;
  logic [7:0] dllp_type;
  logic       dllp_vc0;

  assign dllp_good = dllp_valid_q && dllp_shape_q && dllp_crc == dllp_crc_q;
  assign dllp_type = dllp_q[7:0];
  assign dllp_vc0  = dllp_type[2:0] == 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      acknak_valid <= 1'b0;
      fc_valid     <= 1'b0;
      bad_dllp     <= 1'b0;
    end else begin
      acknak_valid <= dllp_good && (dllp_type == DLLP_ACK || dllp_type == DLLP_NAK);
      fc_valid     <= dllp_good && dllp_vc0 && dllp_fc_kind(dllp_type[7:4]) != FC_NONE;
      bad_dllp     <= dllp_valid_q && !dllp_good;
    end
  end

  always_ff @(posedge clk) begin
    if (dllp_valid_q) begin
      acknak_nak <= dllp_type == DLLP_NAK;
      acknak_seq <= {dllp_q[19:16], dllp_q[31:24]};
      fc_kind    <= dllp_fc_kind(dllp_type[7:4]);
      fc_cls     <= wk_class_e'(dllp_type[5:4]);
      fc_hdr     <= {dllp_q[13:8], dllp_q[23:22]};
      fc_data    <= {dllp_q[19:16], dllp_q[31:24]};
    end
  end

endmodule
