module wk_host_sub_wr
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // axi4 subordinate write channels
    input  logic [AXI_SUB_ID_W-1:0] s_axi_awid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [             7:0] s_axi_awlen,
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [AXI_SUB_ID_W-1:0] s_axi_bid,
    output logic [             1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic                    enable,

    // address decode
    output logic         [AXI_ADDR_W-1:0] dec_addr,
    input  wk_host_dec_t                  dec,

    // requests toward the host input
    output logic         req_valid,
    input  logic         req_ready,
    output wk_host_req_t req,
    input  logic         entered,

    // local configuration and register writes
    output logic        mmio_valid,
    input  logic        mmio_ready,
    output logic        mmio_ecam,
    output logic [27:0] mmio_addr,
    output logic [31:0] mmio_data,
    output logic [ 3:0] mmio_be,
    input  logic        mmio_done,
    input  logic        mmio_error,

    // configuration write completions
    input logic                cfg_done,
    input logic [BENTRY_W-1:0] cfg_entry,
    input logic                cfg_error,

    // memory writes dropped for a blocked port
    output logic              discard,
    output logic [PORT_W-1:0] discard_port
);

  localparam int ENTER_W = 10;
  localparam int DESC_DEPTH = 4;
  localparam int DATA_DEPTH = 32;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    wk_host_dec_t          dec;
    logic [BENTRY_W-1:0]   entry;
  } burst_t;

  typedef struct packed {
    logic [AXI_ADDR_W-3:0] start;
    logic [7:0]            dwords;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    logic                  share_last;
    logic                  cfg;
    logic                  type1;
    logic                  ido;
    logic [PORT_W-1:0]     port;
    logic [BENTRY_W-1:0]   entry;
  } desc_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  logic                                              live_q;

  // address channel
  logic                                              aw_valid_q;
  logic         [AXI_SUB_ID_W-1:0]                   aw_id_q;
  logic         [  AXI_ADDR_W-1:0]                   aw_addr_q;
  logic         [             7:0]                   aw_len_q;
  logic         [             2:0]                   aw_size_q;
  logic         [             1:0]                   aw_burst_q;
  logic                                              aw_take;

  // write response entries
  logic         [    BENTRIES-1:0][AXI_SUB_ID_W-1:0] b_id_q;
  logic         [    BENTRIES-1:0][             1:0] b_resp_q;
  logic         [    BENTRIES-1:0]                   b_seg_done_q;
  logic         [    BENTRIES-1:0]                   b_need_ext_q;
  logic         [    BENTRIES-1:0]                   b_ext_done_q;
  logic         [    BENTRIES-1:0]                   b_wait_q;
  logic         [    BENTRIES-1:0][     ENTER_W-1:0] b_seq_q;
  logic         [    BENTRIES-1:0]                   b_open_q;
  logic         [    BENTRIES-1:0][    BENTRIES-1:0] b_behind_q;
  logic         [    BENTRIES-1:0]                   b_done;
  logic         [    BENTRY_W-1:0]                   b_alloc;
  logic         [    BENTRY_W-1:0]                   b_pick;
  logic                                              b_held_q;
  logic         [    BENTRY_W-1:0]                   b_held_entry_q;
  logic         [    BENTRY_W-1:0]                   b_entry;
  logic                                              b_send;
  logic         [     ENTER_W-1:0]                   entered_q;
  logic         [     ENTER_W-1:0]                   created_q;

  // burst queue and write data
  logic                                              burst_valid;
  logic                                              burst_ready;
  burst_t                                            burst;
  logic                                              burst_in_ready;
  logic                                              w_valid;
  logic                                              w_ready;
  wbeat_t                                            w_beat;
  logic                                              w_in_ready;

  // segmenter
  logic                                              first_beat_q;
  logic         [  AXI_ADDR_W-1:0]                   beat_addr_q;
  logic                                              contig_q;
  logic         [  AXI_STRB_W-1:0]                   consumed_q;
  logic                                              pushed_q;
  logic                                              open_q;
  logic         [  AXI_ADDR_W-3:0]                   start_q;
  logic         [             7:0]                   dwords_q;
  logic         [             3:0]                   first_be_q;
  logic         [             3:0]                   last_be_q;
  logic         [  AXI_STRB_W-1:0]                   acc_strb_q;
  logic         [  AXI_DATA_W-1:0]                   acc_data_q;
  logic                                              mmio_busy_q;
  logic         [    BENTRY_W-1:0]                   mmio_entry_q;

  logic         [  AXI_ADDR_W-1:0]                   beat_addr;
  logic         [  AXI_ADDR_W-1:0]                   aligned;
  logic         [  AXI_STRB_W-1:0]                   lanes;
  logic         [  AXI_STRB_W-1:0]                   beat_strb;
  logic         [  AXI_STRB_W-1:0]                   view_strb;
  logic         [  AXI_DATA_W-1:0]                   view_data;
  logic         [  AXI_STRB_W-1:0]                   remain;
  logic         [  AXI_STRB_W-1:0]                   taken;
  logic         [  AXI_STRB_W-1:0]                   left;
  logic                                              block_open;
  logic                                              absorb;
  logic                                              open_n;
  logic         [  AXI_ADDR_W-3:0]                   start_n;
  logic         [             7:0]                   dwords_n;
  logic         [             3:0]                   first_be_n;
  logic         [             3:0]                   last_be_n;
  logic                                              close;
  logic                                              share_last;
  logic                                              segment;
  logic                                              send;
  logic                                              single;
  logic                                              one_dw;
  logic                                              aw_one_dw;
  logic                                              need_push;
  logic                                              seg_go;
  logic                                              seg_close;
  logic                                              seg_beat_done;
  logic                                              seg_burst_done;
  logic                                              local_go;
  logic         [  AXI_ADDR_W-1:0]                   next_addr;
  logic                                              next_contig;
  logic         [  AXI_ADDR_W-1:0]                   size_bytes;
  logic         [  AXI_ADDR_W-1:0]                   wrap_bytes;
  logic         [             3:0]                   lane_be;
  logic         [            31:0]                   lane_data;
  logic         [             3:0][             3:0] raw_be;

  logic                                              desc_push;
  desc_t                                             desc_in;
  logic                                              desc_in_ready;
  logic                                              desc_valid;
  logic                                              desc_pop;
  desc_t                                             desc;
  logic                                              data_push;
  logic                                              data_in_ready;
  logic                                              data_valid;
  logic                                              data_pop;
  logic         [  AXI_DATA_W-1:0]                   data_head;

  // former
  logic         [             5:0]                   out_beat_q;
  logic         [  AXI_DATA_W-1:0]                   prev_q;
  logic         [             2:0]                   hdr_dw;
  logic         [             5:0]                   out_beats;
  logic         [             5:0]                   in_beats;
  logic         [             2:0]                   shift;
  logic                                              need_head;
  logic         [  AXI_DATA_W-1:0]                   header;
  logic         [  AXI_DATA_W-1:0]                   window;
  logic                                              form_go;
  logic                                              form_valid;
  logic                                              form_ready;
  wk_host_req_t                                      form;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= enable;
  end

  // address channel register
  assign s_axi_awready = rst_n && live_q && !aw_valid_q;
  assign dec_addr      = aw_addr_q;
  assign aw_take       = aw_valid_q && burst_in_ready && !(&b_open_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (s_axi_awvalid && s_axi_awready) begin
      aw_valid_q <= 1'b1;
    end else if (aw_take) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axi_awvalid && s_axi_awready) begin
      aw_id_q    <= s_axi_awid;
      aw_addr_q  <= s_axi_awaddr;
      aw_len_q   <= s_axi_awlen;
      aw_size_q  <= s_axi_awsize;
      aw_burst_q <= s_axi_awburst;
    end
  end

  // fill levels of these fifos are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(2)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (burst_in_ready),
      .in_data  ({aw_addr_q, aw_len_q, aw_size_q, aw_burst_q, dec, b_alloc}),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axi_wvalid && live_q),
      .in_ready (w_in_ready),
      .in_data  ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_beat),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_wready = w_in_ready && live_q;

  // burst kinds
  // A burst to a blocked port is walked like any other, so that each memory
  // write it would have made is counted at that port, and nothing is pushed.
  assign segment = burst.dec.target == DEC_MEM;
  assign send = !burst.dec.blocked;
  assign single = burst.len == 8'd0;

  // configuration and register accesses are one beat inside one dword
  assign one_dw = single && burst.size <= 3'd2;
  assign aw_one_dw = aw_len_q == 8'd0 && aw_size_q <= 3'd2;

  // beat address of the next beat
  assign beat_addr = first_beat_q ? burst.addr : beat_addr_q;
  assign size_bytes = AXI_ADDR_W'(1) << burst.size;

  // wrap bursts are 2, 4, 8 or 16 beats
  always_comb begin
    case (burst.len)
      8'd1: wrap_bytes = size_bytes << 1;
      8'd3: wrap_bytes = size_bytes << 2;
      8'd7: wrap_bytes = size_bytes << 3;
      default: wrap_bytes = size_bytes << 4;
    endcase
  end

  assign aligned = beat_addr & ~(size_bytes - 1'b1);

  always_comb begin
    next_addr   = aligned + size_bytes;
    next_contig = next_addr[3:0] == 4'd0;
    block_open  = next_addr[3:0] != 4'd0 && !w_beat.last;
    if (burst.burst == BURST_FIXED) begin
      next_addr   = beat_addr;
      next_contig = 1'b0;
      block_open  = 1'b0;
    end else if (burst.burst == BURST_WRAP && (next_addr & (wrap_bytes - 1'b1)) == '0) begin
      next_addr   = next_addr - wrap_bytes;
      next_contig = 1'b0;
      block_open  = 1'b0;
    end
  end

  // active lanes of the beat
  always_comb begin
    logic [4:0] lane_end;

    lane_end = 5'(aligned[3:0]) + 5'(size_bytes);
    for (int k = 0; k < AXI_STRB_W; k++) begin
      lanes[k] = 4'(k) >= beat_addr[3:0] && 5'(k) < lane_end;
    end
  end

  // Narrow beats that climb through one block are collected into one view
  // before the walk, because the former takes each block's data from a
  // single data beat.
  assign beat_strb = w_beat.strb & lanes;
  assign view_strb = acc_strb_q | beat_strb;

  always_comb begin
    for (int k = 0; k < AXI_STRB_W; k++) begin
      view_data[8*k+:8] = acc_strb_q[k] ? acc_data_q[8*k+:8] : w_beat.data[8*k+:8];
    end
  end

  assign remain = view_strb & ~consumed_q;

  always_comb begin
    for (int dw = 0; dw < 4; dw++) raw_be[dw] = w_beat.strb[4*dw+:4];
  end

  // Walk the dwords of the view and stop where the open tlp has to end.
  // A tlp continues only from byte 3 of one dword into byte 0 of the next,
  // so a dword with two runs of strobes ends one tlp and starts another, and
  // a tlp still open after the walk ends on byte 3 of dword 3.
  always_comb begin
    logic [3:0] rest;
    logic [3:0] run;
    logic       end3;
    logic       stop;
    logic       join_dw;

    open_n     = open_q;
    start_n    = start_q;
    dwords_n   = dwords_q;
    first_be_n = first_be_q;
    last_be_n  = last_be_q;
    end3       = open_q;
    taken      = '0;
    close      = 1'b0;
    stop       = 1'b0;
    for (int dw = 0; dw < 4; dw++) begin
      rest = remain[4*dw+:4];
      run  = low_run(rest);
      if (!stop) begin
        join_dw = open_n && rest[0] && end3 && (dw != 0 || (contig_q && beat_addr[8:4] != 5'd0));
        if (open_n && !join_dw) begin
          close = 1'b1;
          stop  = 1'b1;
        end else if (rest != 4'h0) begin
          if (join_dw) begin
            dwords_n = dwords_n + 1'b1;
          end else begin
            open_n     = 1'b1;
            start_n    = {beat_addr[AXI_ADDR_W-1:4], 2'(dw)};
            dwords_n   = 8'd1;
            first_be_n = run;
          end
          last_be_n      = run;
          end3           = run[3];
          taken[4*dw+:4] = run;
          if (!run[3]) begin
            close = 1'b1;
            stop  = 1'b1;
          end
        end
      end
    end
    if (!stop && open_n && w_beat.last) close = 1'b1;
  end

  assign left = remain & ~taken;
  assign share_last = close && taken != '0 && left != '0;

  // one closed tlp or one view per cycle
  assign absorb = burst_valid && w_valid && segment && block_open;
  assign need_push = !pushed_q && taken != '0;
  assign seg_go = burst_valid && w_valid && segment && !block_open &&
      (!need_push || data_in_ready || !send) && (!close || desc_in_ready || !send);
  assign seg_close = seg_go && close;
  assign seg_beat_done = seg_go && (!close || left == '0);

  // single-beat configuration and register writes, everything else is drained
  assign lane_be = raw_be[burst.addr[3:2]];
  assign lane_data = w_beat.data[32*burst.addr[3:2]+:32];

  always_comb begin
    local_go = 1'b0;
    if (burst_valid && w_valid && !segment) begin
      if (one_dw && burst.dec.target == DEC_CFG && !burst.dec.blocked) begin
        local_go = data_in_ready && desc_in_ready;
      end else if (one_dw && (burst.dec.target == DEC_LOCAL || burst.dec.target == DEC_REG)) begin
        local_go = mmio_ready && !mmio_busy_q;
      end else begin
        local_go = 1'b1;
      end
    end
  end

  assign mmio_valid = burst_valid && w_valid && !segment && one_dw && !mmio_busy_q &&
      (burst.dec.target == DEC_LOCAL || burst.dec.target == DEC_REG);
  assign mmio_ecam = burst.dec.target == DEC_LOCAL;
  assign mmio_addr = mmio_ecam ? {burst.addr[27:2], 2'b00} : {12'd0, burst.addr[15:2], 2'b00};
  assign mmio_data = lane_data;
  assign mmio_be = lane_be;

  assign w_ready = seg_beat_done || local_go || absorb;
  assign seg_burst_done = (seg_beat_done || local_go) && w_beat.last;
  assign burst_ready = seg_burst_done;
  assign discard = seg_close && !send;
  assign discard_port = burst.dec.port;

  // descriptors and beats toward the former
  always_comb begin
    desc_in       = '0;
    desc_in.port  = burst.dec.port;
    desc_in.entry = burst.entry;
    desc_in.type1 = burst.dec.type1;
    if (segment) begin
      desc_in.start      = start_n;
      desc_in.dwords     = dwords_n;
      desc_in.first_be   = first_be_n;
      desc_in.last_be    = (dwords_n == 8'd1) ? 4'h0 : last_be_n;
      desc_in.share_last = share_last;
      desc_in.ido        = burst.dec.ido;
    end else begin
      desc_in.start    = burst.addr[AXI_ADDR_W-1:2];
      desc_in.dwords   = 8'd1;
      desc_in.first_be = lane_be;
      desc_in.cfg   = 1'b1;
    end
  end

  assign desc_push = (seg_close && send) ||
      (local_go && burst.dec.target == DEC_CFG && one_dw && !burst.dec.blocked);
  assign data_push = (seg_go && need_push && send) ||
      (local_go && burst.dec.target == DEC_CFG && one_dw && !burst.dec.blocked);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
      contig_q     <= 1'b0;
      consumed_q   <= '0;
      acc_strb_q   <= '0;
      pushed_q     <= 1'b0;
      open_q       <= 1'b0;
      mmio_busy_q  <= 1'b0;
      created_q    <= '0;
    end else begin
      if (desc_push) created_q <= created_q + 1'b1;
      if (mmio_valid && mmio_ready) mmio_busy_q <= 1'b1;
      else if (mmio_done) mmio_busy_q <= 1'b0;

      if (seg_go && need_push) pushed_q <= 1'b1;
      if (seg_close) begin
        open_q     <= 1'b0;
        consumed_q <= consumed_q | taken;
      end
      if (seg_beat_done) begin
        open_q     <= !close && open_n;
        consumed_q <= '0;
        pushed_q   <= 1'b0;
      end
      if (absorb) acc_strb_q <= view_strb;
      else if (seg_beat_done) acc_strb_q <= '0;
      if (w_ready) first_beat_q <= w_beat.last;
      if (w_ready && !absorb) contig_q <= next_contig && !w_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_beat_done && !close) begin
      start_q    <= start_n;
      dwords_q   <= dwords_n;
      first_be_q <= first_be_n;
      last_be_q  <= last_be_n;
    end
    if (absorb) acc_data_q <= view_data;
    if (w_ready) beat_addr_q <= next_addr;
    if (mmio_valid && mmio_ready) mmio_entry_q <= burst.entry;
  end

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc),
      .count    ()
  );

  wk_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push),
      .in_ready (data_in_ready),
      .in_data  (view_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // tlp former
  assign hdr_dw = (desc.cfg || desc.start[AXI_ADDR_W-3:30] == '0) ? 3'd3 : 3'd4;
  assign out_beats = 6'((9'(hdr_dw) + 9'(desc.dwords) + 9'd3) >> 2);
  assign in_beats = 6'((9'(desc.start[1:0]) + 9'(desc.dwords) + 9'd3) >> 2);
  assign shift = 3'd4 + 3'(desc.start[1:0]) - hdr_dw;
  assign need_head = out_beat_q < in_beats;
  assign window = dw_window({need_head ? data_head : '0, (out_beat_q == '0) ? '0 : prev_q}, shift);

  always_comb begin
    if (desc.cfg) begin
      header = cfg_request_hdr(1'b1, desc.type1, desc.start[25:0], desc.first_be);
    end else begin
      header = mem_request_hdr(1'b1, desc.ido, desc.start, LEN_W'(desc.dwords), desc.first_be,
                               desc.last_be);
    end
  end

  assign form_valid = desc_valid && (!need_head || data_valid);
  assign form_go = form_valid && form_ready;
  assign desc_pop = form_go && form.eop;
  assign data_pop = form_go && need_head && !(out_beat_q == in_beats - 1'b1 && desc.share_last);

  always_comb begin
    form            = '0;
    form.sop        = out_beat_q == '0;
    form.eop        = out_beat_q == out_beats - 1'b1;
    form.nbytes     = form.eop ? end_bytes(hdr_dw[1:0] + desc.dwords[1:0]) : NBYTES_W'(16);
    form.meta       = host_meta(desc.port, desc.cfg ? CLS_NP : CLS_P, 1'b0, desc.ido, MPS_512);
    form.need_tag   = desc.cfg;
    form.cfg        = desc.cfg;
    form.write      = 1'b1;
    form.byte_count = BYTE_COUNT_W'(4);
    form.ctx        = 8'(desc.entry);
    form.data       = window;
    if (out_beat_q == '0) begin
      for (int dw = 0; dw < 4; dw++) begin
        if (dw < int'(hdr_dw)) form.data[32*dw+:32] = header[32*dw+:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (form_go) begin
      out_beat_q <= form.eop ? '0 : out_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (form_go && need_head) prev_q <= data_head;
  end

  // the former's output is registered before the host input arbitration
  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(wk_host_req_t)),
      .DEPTH(2)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (form_valid),
      .in_ready (form_ready),
      .in_data  (form),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write responses of one id return in request order, and those of
  // different ids as they finish, so a slow configuration write holds back
  // only its own id.
  always_comb begin
    b_alloc = '0;
    b_pick  = '0;
    for (int e = BENTRIES - 1; e >= 0; e--) begin
      logic [ENTER_W-1:0] gap;
      gap = entered_q - b_seq_q[e];
      b_done[e] = b_open_q[e] && b_behind_q[e] == '0 && b_seg_done_q[e] &&
          (!b_need_ext_q[e] || b_ext_done_q[e]) && (!b_wait_q[e] || !gap[ENTER_W-1]);
      if (!b_open_q[e]) b_alloc = BENTRY_W'(e);
      if (b_done[e]) b_pick = BENTRY_W'(e);
    end
  end

  // a response offered on b stays until it is taken
  assign b_entry = b_held_q ? b_held_entry_q : b_pick;
  assign s_axi_bvalid = rst_n && (b_held_q || (|b_done));
  assign s_axi_bid = b_id_q[b_entry];
  assign s_axi_bresp = b_resp_q[b_entry];
  assign b_send = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_open_q       <= '0;
      b_behind_q     <= '0;
      b_held_q       <= 1'b0;
      b_held_entry_q <= '0;
      entered_q      <= '0;
      b_seg_done_q   <= '0;
      b_ext_done_q   <= '0;
    end else begin
      b_held_q <= s_axi_bvalid && !s_axi_bready;
      if (!b_held_q) b_held_entry_q <= b_pick;
      if (entered) entered_q <= entered_q + 1'b1;

      for (int e = 0; e < BENTRIES; e++) begin
        if (b_send) b_behind_q[e][b_entry] <= 1'b0;
      end
      if (b_send) b_open_q[b_entry] <= 1'b0;

      if (aw_take) begin
        b_open_q[b_alloc] <= 1'b1;
        for (int e = 0; e < BENTRIES; e++) begin
          b_behind_q[b_alloc][e] <= b_open_q[e] && b_id_q[e] == aw_id_q &&
              !(b_send && b_entry == BENTRY_W'(e));
        end
        b_seg_done_q[b_alloc] <= 1'b0;
        b_ext_done_q[b_alloc] <= 1'b0;
      end
      if (seg_burst_done) b_seg_done_q[burst.entry] <= 1'b1;
      if (cfg_done) b_ext_done_q[cfg_entry] <= 1'b1;
      if (mmio_done) b_ext_done_q[mmio_entry_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      b_id_q[b_alloc]       <= aw_id_q;
      b_need_ext_q[b_alloc] <= 1'b0;
      b_wait_q[b_alloc]     <= 1'b0;
      b_resp_q[b_alloc]     <= RESP_OKAY;
      unique case (dec.target)
        DEC_MEM: b_wait_q[b_alloc] <= !dec.blocked;
        DEC_CFG: begin
          if (!aw_one_dw || dec.blocked) b_resp_q[b_alloc] <= RESP_SLVERR;
          else b_need_ext_q[b_alloc] <= 1'b1;
        end
        DEC_LOCAL, DEC_REG: begin
          if (!aw_one_dw) b_resp_q[b_alloc] <= RESP_SLVERR;
          else b_need_ext_q[b_alloc] <= 1'b1;
        end
        DEC_CFG_UR: b_resp_q[b_alloc] <= RESP_SLVERR;
        DEC_CFG_NONE: if (!aw_one_dw) b_resp_q[b_alloc] <= RESP_SLVERR;
        default: b_resp_q[b_alloc] <= RESP_DECERR;
      endcase
    end
    if (seg_burst_done) b_seq_q[burst.entry] <= created_q + ENTER_W'(desc_push);
    if (cfg_done && cfg_error) b_resp_q[cfg_entry] <= RESP_SLVERR;
    if (mmio_done && mmio_error) b_resp_q[mmio_entry_q] <= RESP_SLVERR;
  end

endmodule
