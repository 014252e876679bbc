module wk_lp_phy
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
(
    input int   port,
    input logic clk,
    input logic rst_n,

    output logic      link_up,
    output wk_rate_e  link_rate,
    output wk_width_e link_width,
    input  logic      link_disable,
    input  logic      link_retrain,

    output logic                   rx_valid,
    output logic    [  BEAT_W-1:0] rx_data,
    output logic                   rx_sop,
    output logic                   rx_eop,
    output wk_pkt_e                rx_type,
    output logic    [NBYTES_W-1:0] rx_nbytes,

    input  logic                   tx_valid,
    output logic                   tx_ready,
    input  logic    [  BEAT_W-1:0] tx_data,
    input  logic                   tx_sop,
    input  logic                   tx_eop,
    input  wk_pkt_e                tx_type,
    input  logic    [NBYTES_W-1:0] tx_nbytes,
    input  logic                   tx_nullify
);

  /* verilator no_inline_module */

  // lane rate in thousandths of a byte per core cycle
  localparam int LANE_RATE[3] = '{651, 1302, 2564};
  localparam int FRAMING = 2;
  localparam int RETRAIN_CYCLES = 24;
  // link data, framing included, that the physical layer may hold behind the
  // receive stream (interface specification, Receive and transmit streams)
  localparam int RX_HOLD_BYTES = 384;

  typedef enum int {
    PHY_DOWN,
    PHY_TRAINING,
    PHY_UP,
    PHY_RETRAINING
  } phy_state_e;

  phy_state_e state;
  int count;
  int rx_budget;
  int tx_budget;
  packet_t rx_pending[$];
  int rx_pending_bytes;
  int rx_overflow_count;
  int rx_overflow_handled;
  int rx_offset;
  bytes_t tx_bytes;
  bit tx_open;
  wk_pkt_e tx_open_type;
  logic tx_stalled;
  logic [BEAT_W-1:0] tx_data_held;
  logic tx_sop_held;
  logic tx_eop_held;
  logic link_disable_prev;

  function automatic int lanes(wk_width_e width);
    return width == WIDTH_X4 ? 4 : width == WIDTH_X2 ? 2 : 1;
  endfunction

  function automatic int rate_milli();
    return LANE_RATE[int'(link_rate)>2?2 : int'(link_rate)] * lanes(link_width);
  endfunction

  // link state
  always @(posedge clk) begin
    wk_lp_port port_state;
    port_state = lp[port];
    if (!rst_n) begin
      state <= PHY_DOWN;
      count <= 0;
      rx_overflow_handled <= 0;
      link_up <= 1'b0;
      link_rate <= RATE_GEN3;
      link_width <= WIDTH_X4;
      port_state.phy_up = 1'b0;
    end else begin
      port_state.phy_up = state == PHY_UP || state == PHY_RETRAINING;
      case (state)
        PHY_DOWN: begin
          rx_overflow_handled <= rx_overflow_count;
          if (port_state.train && !link_disable) begin
            state <= PHY_TRAINING;
            count <= port_state.train_cycles;
          end
        end
        PHY_TRAINING: begin
          if (link_disable || !port_state.train) state <= PHY_DOWN;
          else if (count == 0) begin
            state <= PHY_UP;
            link_up <= 1'b1;
            link_rate <= port_state.rate;
            link_width <= port_state.width;
          end else count <= count - 1;
        end
        PHY_UP, PHY_RETRAINING: begin
          if (link_disable || !port_state.train) begin
            state   <= PHY_DOWN;
            link_up <= 1'b0;
            port_state.link_downs++;
          end else if (state == PHY_UP && (link_retrain || port_state.retrain_request ||
                                           rx_overflow_count != rx_overflow_handled)) begin
            state <= PHY_RETRAINING;
            count <= RETRAIN_CYCLES;
            rx_overflow_handled <= rx_overflow_count;
            port_state.retrain_request = 1'b0;
            port_state.retrains++;
          end else if (state == PHY_RETRAINING) begin
            // an overflow found as the retrain began needs no second one
            rx_overflow_handled <= rx_overflow_count;
            if (count == 0) begin
              state <= PHY_UP;
              link_rate <= port_state.rate;
              link_width <= port_state.width;
            end else count <= count - 1;
          end
        end
        default: state <= PHY_DOWN;
      endcase
    end
  end

  function automatic void take_packet(packet_t packet);
    rx_pending.push_back(packet);
    rx_pending_bytes += packet.bytes.size() + FRAMING;
  endfunction

  // Partner to block. The link carries the partner's packets back to back at
  // its rate and is never held back. What it has carried and the stream has not
  // yet presented is the hold, which the interface specification bounds at
  // RX_HOLD_BYTES. A beat is presented once the link has carried its bytes, so
  // behind a run of packets that the stream carries slower than the link, beats
  // follow one per cycle until the hold is empty. A packet that would fill the
  // hold past its bound is lost with every packet after it on the link, and the
  // link retrains, as after a receiver error.
  always @(posedge clk) begin
    wk_lp_port port_state;
    port_state = lp[port];
    rx_valid <= 1'b0;
    rx_sop   <= 1'b0;
    rx_eop   <= 1'b0;
    if (!rst_n) begin
      rx_overflow_count <= 0;
    end
    if (!rst_n || state == PHY_DOWN || state == PHY_TRAINING) begin
      rx_budget <= 0;
      rx_pending.delete();
      rx_pending_bytes = 0;
      rx_offset = 0;
      port_state.clear_queues();
    end else begin
      int budget;
      int hold;
      bit link_carries;

      // the link carries nothing while it retrains, and what it holds still leaves
      link_carries = state == PHY_UP && rx_overflow_count == rx_overflow_handled;
      budget = rx_budget + (link_carries ? rate_milli() : 0);

      // the next packet goes onto the link once the last has left the stream
      if (link_carries && rx_pending.size() == 0 && port_state.to_block.size() != 0)
        take_packet(port_state.to_block.pop_front());

      if (rx_pending.size() != 0) begin
        automatic int remaining = rx_pending[0].bytes.size() - rx_offset;
        automatic int beat_bytes = remaining > BEAT_BYTES ? BEAT_BYTES : remaining;
        automatic int cost = beat_bytes + (rx_offset == 0 ? FRAMING : 0);
        if (budget >= 1000 * cost) begin
          logic [BEAT_W-1:0] beat;
          beat = '0;
          for (int k = 0; k < beat_bytes; k++) beat[8*k+:8] = rx_pending[0].bytes[rx_offset+k];
          rx_valid <= 1'b1;
          rx_data <= beat;
          rx_sop <= rx_offset == 0;
          rx_eop <= remaining <= BEAT_BYTES && !rx_pending[0].cut;
          rx_type <= rx_pending[0].dllp ? PKT_DLLP : PKT_TLP;
          rx_nbytes <= NBYTES_W'(beat_bytes);
          budget -= 1000 * cost;
          rx_pending_bytes -= cost;
          rx_offset += beat_bytes;
          if (rx_offset >= rx_pending[0].bytes.size()) begin
            if (!rx_pending[0].dllp && !rx_pending[0].cut)
              port_state.last_rx_eop_cycle = cycle + 1;
            if (rx_pending[0].tlp != null) rx_pending[0].tlp.rx_done = cycle + 1;
            void'(rx_pending.pop_front());
            rx_offset = 0;
          end
        end
      end

      // Link time beyond a one-beat start carries the packets that the partner
      // has sent, back to back, and an idle link banks no more than that start.
      while (link_carries && port_state.to_block.size() != 0 &&
             budget > 1000 * (BEAT_BYTES + FRAMING) && budget >= 1000 * rx_pending_bytes)
        take_packet(port_state.to_block.pop_front());
      if (budget > 1000 * (BEAT_BYTES + FRAMING) && budget > 1000 * rx_pending_bytes)
        budget = 1000 * (BEAT_BYTES + FRAMING) > 1000 * rx_pending_bytes ?
            1000 * (BEAT_BYTES + FRAMING) : 1000 * rx_pending_bytes;

      hold = budget < 1000 * rx_pending_bytes ? budget : 1000 * rx_pending_bytes;
      if (hold > port_state.rx_hold_peak) port_state.rx_hold_peak = hold;
      if (hold > 1000 * RX_HOLD_BYTES) begin
        // keep the packets that fit the hold whole, lose the one that crosses it
        automatic int kept = 0;
        automatic int carried = 1000 * RX_HOLD_BYTES;
        automatic int index = 0;
        while (index < rx_pending.size()) begin
          automatic int size = rx_pending[index].bytes.size() + FRAMING -
              (index == 0 && rx_offset != 0 ? rx_offset + FRAMING : 0);
          if (1000 * size > carried) break;
          carried -= 1000 * size;
          kept += size;
          index++;
        end
        while (rx_pending.size() > index) begin
          if (rx_pending[$].dllp) port_state.rx_lost_dllps++;
          else port_state.rx_lost_tlps++;
          void'(rx_pending.pop_back());
        end
        if (index == 0) rx_offset = 0;
        rx_pending_bytes = kept;
        budget = 1000 * kept;
        port_state.rx_overflows++;
        rx_overflow_count <= rx_overflow_count + 1;
      end
      port_state.tx_busy = rx_pending.size() != 0;
      rx_budget <= budget;
    end
  end

  // block to partner, whole packets with the pace on tx_ready
  always @(posedge clk) begin
    wk_lp_port port_state;
    port_state = lp[port];
    if (!rst_n || state == PHY_DOWN || state == PHY_TRAINING) begin
      // a tlp cut off by the link going down is reported with the header bytes that arrived
      if (rst_n && tx_open && tx_open_type == PKT_TLP && tx_bytes.size() >= BEAT_BYTES) begin
        automatic wk_tlp cut = new();
        for (int k = 2; k < tx_bytes.size(); k++) cut.b.push_back(tx_bytes[k]);
        cut.port = port;
        cut.seen = cycle;
        log_link(EV_EGRESS_CUT, port, cut);
      end
      tx_ready  <= 1'b0;
      tx_budget <= 0;
      tx_open = 1'b0;
      tx_bytes.delete();
      tx_stalled <= 1'b0;
      port_state.egress_open = 1'b0;
    end else begin
      int budget;
      budget = tx_budget + rate_milli();

      // held outputs while stalled
      if (tx_stalled && !(link_disable && !link_disable_prev)) begin
        if (!tx_valid) error($sformatf("port %0d tx_valid fell while stalled", port));
        else if (tx_data != tx_data_held || tx_sop != tx_sop_held || tx_eop != tx_eop_held)
          error($sformatf("port %0d transmit beat changed while stalled", port));
      end

      // no gaps inside a packet
      if (tx_open && !tx_valid && !link_disable) begin
        error($sformatf("port %0d tx_valid fell inside a packet", port));
        tx_open = 1'b0;
        tx_bytes.delete();
        port_state.abandoned_received++;
      end

      if (tx_valid && tx_sop && tx_type == PKT_TLP && port_state.first_tx_sop_cycle == 0)
        port_state.first_tx_sop_cycle = cycle;

      if (tx_valid && tx_ready) begin
        automatic int beat_bytes = tx_eop ? int'(tx_nbytes) : BEAT_BYTES;
        automatic int spent;
        if (tx_sop && tx_open) begin
          error($sformatf("port %0d sop inside an open packet", port));
          tx_bytes.delete();
        end
        if (!tx_sop && !tx_open) error($sformatf("port %0d beat outside a packet", port));
        if (tx_sop) tx_open_type = tx_type;
        else if (tx_type != tx_open_type)
          error($sformatf("port %0d type changed in a packet", port));
        if (tx_eop && (tx_nbytes == 0 || int'(tx_nbytes) > BEAT_BYTES))
          error($sformatf("port %0d bad tx_nbytes %0d", port, tx_nbytes));
        for (int k = 0; k < beat_bytes; k++) tx_bytes.push_back(tx_data[8*k+:8]);
        for (int k = beat_bytes; k < BEAT_BYTES; k++)
        if (tx_data[8*k+:8] != 8'h00)
          error($sformatf("port %0d nonzero byte beyond tx_nbytes", port));
        spent = beat_bytes + (tx_sop ? FRAMING : 0);
        budget -= 1000 * spent;
        port_state.tx_bytes += 64'(spent);
        tx_open = !tx_eop;
        if (tx_eop) begin
          packet_t packet;
          packet.bytes = tx_bytes;
          packet.dllp = tx_type == PKT_DLLP;
          packet.nullified = tx_nullify && tx_type == PKT_TLP;
          port_state.from_block.push_back(packet);
          tx_bytes.delete();
        end
      end

      port_state.egress_open = tx_open && tx_open_type == PKT_TLP;
      tx_stalled <= tx_valid && !tx_ready;
      tx_data_held <= tx_data;
      tx_sop_held <= tx_sop;
      tx_eop_held <= tx_eop;
      if (budget > 1000 * (BEAT_BYTES + FRAMING)) budget = 1000 * (BEAT_BYTES + FRAMING);
      tx_ready <= state == PHY_UP && budget >= 0 && !(port_state.hold_tx && !tx_open);
      tx_budget <= budget;
    end
    link_disable_prev <= link_disable;
  end

endmodule
