module wk_host_sub_rd
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // axi4 subordinate read address channel
    input  logic [AXI_SUB_ID_W-1:0] s_axi_arid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic                    enable,

    // address decode
    output logic         [AXI_ADDR_W-1:0] dec_addr,
    input  wk_host_dec_t                  dec,

    // read slot allocation
    output logic                             alloc_valid,
    input  logic                             alloc_ready,
    input  logic          [      SLOT_W-1:0] alloc_slot,
    output wk_host_slot_t                    alloc_info,
    output logic          [     WORDS_W-1:0] alloc_words,
    output logic                             alloc_force_buffer,
    output logic          [AXI_SUB_ID_W-1:0] probe_id,
    input  logic                             probe_busy,
    input  logic          [  RDBUF_ADDR_W:0] free_words,

    // requests toward the host input
    output logic         req_valid,
    input  logic         req_ready,
    output wk_host_req_t req,

    // local configuration and register reads
    output logic              mmio_valid,
    input  logic              mmio_ready,
    output logic              mmio_ecam,
    output logic [      27:0] mmio_addr,
    output logic [       3:0] mmio_be,
    output logic [SLOT_W-1:0] mmio_slot
);

  typedef enum logic [2:0] {
    KIND_LOCAL,
    KIND_WHOLE,
    KIND_WRAP,
    KIND_BEATS,
    KIND_CFG,
    KIND_MMIO
  } kind_e;

  logic                               live_q;

  // address channel register
  logic                               ar_valid_q;
  logic            [AXI_SUB_ID_W-1:0] ar_id_q;
  logic            [  AXI_ADDR_W-1:0] ar_addr_q;
  logic            [             7:0] ar_len_q;
  logic            [             2:0] ar_size_q;
  logic                               one_dw;
  logic            [             1:0] ar_burst_q;
  logic                               ar_take;

  // burst being split
  logic                               bu_valid_q;
  logic            [AXI_SUB_ID_W-1:0] bu_id_q;
  logic            [  AXI_ADDR_W-1:0] bu_addr_q;
  logic            [             7:0] bu_len_q;
  logic            [             2:0] bu_size_q;
  logic            [             1:0] bu_burst_q;
  wk_host_target_e                    bu_target_q;
  logic            [      PORT_W-1:0] bu_port_q;
  logic                               bu_type1_q;
  logic                               bu_ido_q;
  kind_e                              bu_kind_q;
  logic            [             1:0] bu_resp_q;
  logic                               bu_narrow_q;
  logic            [             7:0] beat_q;
  logic            [  AXI_ADDR_W-1:0] beat_addr_q;

  kind_e                              kind;
  logic                               narrow;
  logic            [             1:0] local_resp;
  logic            [  AXI_ADDR_W-1:0] size_bytes;
  logic            [  AXI_ADDR_W-1:0] wrap_bytes;
  logic            [  AXI_ADDR_W-1:0] aligned;
  logic            [  AXI_ADDR_W-1:0] beat_addr;
  logic            [  AXI_ADDR_W-1:0] next_addr;
  logic            [  AXI_ADDR_W-1:0] start;
  logic            [     BYTES_W-1:0] stop;
  logic            [     BYTES_W-1:0] last_byte;
  logic            [     BYTES_W-1:0] total;
  logic            [         LEN_W:0] dwords;
  logic            [             3:0] first_be;
  logic            [             3:0] last_be;
  logic            [             3:0] dw_be;
  logic                               last_sub;
  logic                               fifo_ready;
  logic                               alloc_go;
  logic            [      BEAT_W-1:0] header;
  wk_host_req_t                       req_in;
  logic                               req_in_ready;
  logic                               mmio_pending_q;
  logic                               ar_buffered;
  logic            [       WORDS_W:0] ar_words;
  logic                               ar_room;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // A burst that will wait behind a read of its own id, and every wrap or
  // narrow burst, is taken on ar only once the bursts ahead of it have their
  // slots and the read buffer has its room, so that its ar handshake is what
  // waits for the room. Other bursts are taken at once.
  assign probe_id = s_axi_arid;
  assign ar_buffered = probe_busy || (ar_valid_q && ar_id_q == s_axi_arid) ||
      (bu_valid_q && bu_id_q == s_axi_arid) ||
      (s_axi_arlen != '0 && (s_axi_arburst != BURST_INCR || s_axi_arsize != 3'd4));

  always_comb begin
    logic [BYTES_W-1:0] unit;
    logic [BYTES_W-1:0] span;
    logic [BYTES_W-1:0] first;
    logic [BYTES_W-1:0] end_byte;
    unit = BYTES_W'(1) << s_axi_arsize;
    span = BYTES_W'({1'b0, s_axi_arlen} + 9'd1) << s_axi_arsize;
    first = BYTES_W'(s_axi_araddr[11:0]) & ~(unit - 1'b1);
    end_byte = first + span - 1'b1;
    ar_words = (WORDS_W + 1)'((end_byte >> 5) - BYTES_W'(s_axi_araddr[11:5])) + 1'b1;
    if (s_axi_arburst == BURST_WRAP && s_axi_arlen != '0) begin
      first = BYTES_W'(s_axi_araddr[11:0]) & ~(span - 1'b1);
      end_byte = first + span - 1'b1;
      ar_words = (WORDS_W + 1)'((end_byte >> 5) - (first >> 5)) + 1'b1;
    end
    if (s_axi_arburst == BURST_FIXED) ar_words = (WORDS_W + 1)'(s_axi_arlen) + 1'b1;
  end

  assign ar_room = !ar_buffered || (!bu_valid_q && free_words >= (RDBUF_ADDR_W + 1)'(ar_words));
  assign s_axi_arready = rst_n && live_q && enable && !ar_valid_q && ar_room;
  assign dec_addr = ar_addr_q;
  assign ar_take = ar_valid_q && !bu_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      ar_valid_q <= 1'b1;
    end else if (ar_take) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) begin
      ar_id_q    <= s_axi_arid;
      ar_addr_q  <= s_axi_araddr;
      ar_len_q   <= s_axi_arlen;
      ar_size_q  <= s_axi_arsize;
      ar_burst_q <= s_axi_arburst;
    end
  end

  // burst classification, a configuration or register access is one beat inside one dword
  assign one_dw = ar_len_q == 8'd0 && ar_size_q <= 3'd2;

  // narrow incr and wrap bursts of several beats are read whole and played
  // back from the read buffer
  always_comb begin
    logic [11:0] first_aligned;
    logic [12:0] burst_end;
    logic        crosses;

    first_aligned = ar_addr_q[11:0] & ~((12'd1 << ar_size_q) - 12'd1);
    burst_end     = 13'(first_aligned) + (13'({1'b0, ar_len_q} + 9'd1) << ar_size_q);
    crosses       = burst_end > 13'd4096;
    kind          = KIND_LOCAL;
    narrow        = 1'b0;
    local_resp    = RESP_SLVERR;
    unique case (dec.target)
      DEC_MEM: begin
        if (dec.blocked || ar_size_q > 3'd4) begin
          kind = KIND_LOCAL;
        end else if (ar_len_q == 8'd0 && ar_burst_q != 2'b11) begin
          kind = KIND_WHOLE;
        end else if (ar_burst_q == BURST_WRAP) begin
          kind   = KIND_WRAP;
          narrow = ar_size_q != 3'd4;
        end else if (ar_burst_q == BURST_INCR) begin
          kind   = crosses ? KIND_LOCAL : KIND_WHOLE;
          narrow = ar_size_q != 3'd4;
        end else if (ar_burst_q == BURST_FIXED) begin
          kind = KIND_BEATS;
        end
      end
      DEC_CFG: begin
        local_resp = one_dw ? RESP_OKAY : RESP_SLVERR;
        if (one_dw && !dec.blocked) kind = KIND_CFG;
      end
      DEC_CFG_UR, DEC_CFG_NONE: local_resp = one_dw ? RESP_OKAY : RESP_SLVERR;
      DEC_LOCAL, DEC_REG: begin
        if (one_dw) kind = KIND_MMIO;
      end
      default: local_resp = RESP_DECERR;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bu_valid_q <= 1'b0;
    end else if (ar_take) begin
      bu_valid_q <= 1'b1;
    end else if (alloc_go && last_sub) begin
      bu_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      bu_id_q    <= ar_id_q;
      bu_addr_q  <= ar_addr_q;
      bu_len_q   <= ar_len_q;
      bu_size_q  <= ar_size_q;
      bu_burst_q <= ar_burst_q;
      bu_target_q <= dec.target;
      bu_port_q   <= dec.port;
      bu_type1_q  <= dec.type1;
      bu_ido_q    <= dec.ido;
      bu_kind_q  <= kind;
      bu_resp_q  <= local_resp;
      bu_narrow_q <= narrow && kind != KIND_LOCAL;
    end
    if (ar_take) begin
      beat_q <= '0;
    end else if (alloc_go) begin
      beat_q      <= beat_q + 1'b1;
      beat_addr_q <= next_addr;
    end
  end

  // address of the beat a per-beat request reads
  assign beat_addr  = (beat_q == '0) ? bu_addr_q : beat_addr_q;
  assign size_bytes = AXI_ADDR_W'(1) << bu_size_q;
  assign aligned    = beat_addr & ~(size_bytes - 1'b1);

  always_comb begin
    case (bu_len_q)
      8'd1: wrap_bytes = size_bytes << 1;
      8'd3: wrap_bytes = size_bytes << 2;
      8'd7: wrap_bytes = size_bytes << 3;
      default: wrap_bytes = size_bytes << 4;
    endcase
  end

  always_comb begin
    next_addr = aligned + size_bytes;
    if (bu_burst_q == BURST_FIXED) begin
      next_addr = beat_addr;
    end else if (bu_burst_q == BURST_WRAP && (next_addr & (wrap_bytes - 1'b1)) == '0) begin
      next_addr = next_addr - wrap_bytes;
    end
  end

  assign last_sub = bu_kind_q != KIND_BEATS || beat_q == bu_len_q;

  // byte range of the request
  always_comb begin
    unique case (bu_kind_q)
      KIND_WHOLE: begin
        start = bu_addr_q;
        stop  = BYTES_W'(bu_addr_q & ~(size_bytes - 1'b1)) +
            (BYTES_W'({1'b0, bu_len_q} + 9'd1) << bu_size_q);
      end
      KIND_WRAP: begin
        start = bu_addr_q & ~(wrap_bytes - 1'b1);
        stop  = BYTES_W'(start) + BYTES_W'(wrap_bytes);
      end
      KIND_BEATS: begin
        start = beat_addr;
        stop  = BYTES_W'(aligned) + BYTES_W'(size_bytes);
      end
      default: begin
        start = {bu_addr_q[AXI_ADDR_W-1:2], 2'b00};
        stop  = BYTES_W'(start) + BYTES_W'(4);
      end
    endcase
    last_byte = stop - 1'b1;
    total     = stop - start[BYTES_W-1:0];
    dwords    = (LEN_W + 1)'(last_byte[BYTES_W-1:2] - start[BYTES_W-1:2]) + 1'b1;
    first_be  = 4'hF << start[1:0];
    last_be   = 4'hF >> (2'd3 - last_byte[1:0]);
    if (dwords == (LEN_W + 1)'(1)) begin
      first_be = first_be & last_be;
      last_be  = 4'h0;
    end
  end

  // byte enables of a configuration or register read
  always_comb begin
    unique case (bu_size_q)
      3'd0: dw_be = 4'h1 << bu_addr_q[1:0];
      3'd1: dw_be = 4'h3 << {bu_addr_q[1], 1'b0};
      default: dw_be = 4'hF;
    endcase
  end

  // slot request
  always_comb begin
    alloc_info = '0;
    alloc_info.id = bu_id_q;
    alloc_info.rlast_en = last_sub;
    alloc_info.half0 = start[4];
    alloc_info.total = total;
    alloc_info.start_low = start[3:0];
    alloc_info.nbeats = (bu_kind_q == KIND_BEATS) ? BEATS_W'(1) : BEATS_W'(bu_len_q) + 1'b1;
    alloc_info.wrap = bu_kind_q == KIND_WRAP;
    alloc_info.wrap_start = 4'((bu_addr_q - start) >> 4);
    alloc_info.narrow = bu_narrow_q;
    alloc_info.size = bu_size_q;
    alloc_info.addr = bu_addr_q[11:0];
    alloc_info.replicate = bu_kind_q == KIND_CFG || bu_kind_q == KIND_MMIO;
    alloc_info.resp = bu_resp_q;
    alloc_info.error = bu_kind_q == KIND_LOCAL;
    alloc_words           = (bu_kind_q == KIND_LOCAL) ? '0 :
        WORDS_W'(last_byte[BYTES_W-1:5] - start[BYTES_W-1:5]) + 1'b1;
    alloc_force_buffer = bu_kind_q == KIND_WRAP || bu_narrow_q;
  end

  always_comb begin
    unique case (bu_kind_q)
      KIND_LOCAL: fifo_ready = 1'b1;
      KIND_MMIO: fifo_ready = !mmio_pending_q;
      default: fifo_ready = req_in_ready;
    endcase
  end

  assign alloc_valid = bu_valid_q && fifo_ready;
  assign alloc_go    = alloc_valid && alloc_ready;

  // request tlp
  always_comb begin
    if (bu_kind_q == KIND_CFG) begin
      header = cfg_request_hdr(1'b0, bu_type1_q, bu_addr_q[27:2], dw_be);
    end else begin
      header = mem_request_hdr(1'b0, bu_ido_q, start[AXI_ADDR_W-1:2], dwords[LEN_W-1:0], first_be,
                               last_be);
    end
  end

  always_comb begin
    req_in = '0;
    req_in.data = header;
    req_in.sop = 1'b1;
    req_in.eop = 1'b1;
    req_in.nbytes     = (bu_kind_q != KIND_CFG && start[AXI_ADDR_W-1:32] != '0) ? NBYTES_W'(16) :
        NBYTES_W'(12);
    req_in.meta = host_meta(bu_port_q, CLS_NP, 1'b0, bu_ido_q, MPS_512);
    req_in.need_tag = 1'b1;
    req_in.cfg = bu_kind_q == KIND_CFG;
    req_in.byte_count = (bu_kind_q == KIND_CFG) ? BYTE_COUNT_W'(4) : total[BYTE_COUNT_W-1:0];
    req_in.lower_addr = (bu_kind_q == KIND_CFG) ? 7'd0 : start[6:0];
    req_in.ctx = 8'(alloc_slot);
  end

  // the fill level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(wk_host_req_t)),
      .DEPTH(2)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_go && (bu_kind_q != KIND_LOCAL) && (bu_kind_q != KIND_MMIO)),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one register read or configuration read of bus 0 at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mmio_pending_q <= 1'b0;
    end else if (alloc_go && bu_kind_q == KIND_MMIO) begin
      mmio_pending_q <= 1'b1;
    end else if (mmio_ready) begin
      mmio_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_go && bu_kind_q == KIND_MMIO) begin
      mmio_ecam <= bu_target_q == DEC_LOCAL;
      mmio_addr <= (bu_target_q == DEC_LOCAL) ? {bu_addr_q[27:2], 2'b00} :
          {12'd0, bu_addr_q[15:2], 2'b00};
      mmio_be <= dw_be;
      mmio_slot <= alloc_slot;
    end
  end

  assign mmio_valid = mmio_pending_q;

endmodule
