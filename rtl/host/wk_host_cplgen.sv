module wk_host_cplgen
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // inbound reads in the order their bursts were issued
    input  logic              plan_valid,
    output logic              plan_ready,
    input  logic [      11:0] plan_addr,
    input  logic [       3:0] plan_first_be,
    input  logic [       3:0] plan_last_be,
    input  logic [   LEN_W:0] plan_dwords,
    input  logic [      15:0] plan_requester_id,
    input  logic [       7:0] plan_tag,
    input  logic              plan_ro,
    input  logic              plan_ido,
    input  logic [PORT_W-1:0] plan_port,
    input  logic              plan_ur,

    // maximum payload size and read completion boundary of each root port
    input wk_mps_e [NUM_ROOT_PORTS-1:0] mps,
    input logic    [NUM_ROOT_PORTS-1:0] rcb_128,

    // axi4 manager read data channel, with the reads of one port outstanding at a time
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_MGR_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,

    // completions toward the host input
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic         [  BEAT_W-1:0] out_data,
    output logic                        out_sop,
    output logic                        out_eop,
    output logic         [NBYTES_W-1:0] out_nbytes,
    output wk_tlp_meta_t                out_meta,

    output logic              err_abort,
    output logic              err_unsupported,
    output logic [BEAT_W-1:0] err_hdr
);

  // A whole completion of 512 bytes that starts inside a beat spans 33 beats,
  // and all of them must fit before its descriptor is written.
  localparam int DATA_DEPTH = 33;
  localparam int DESC_DEPTH = 4;
  localparam int PLAN_DEPTH = 4;
  localparam int PLANS_W = $clog2(PLAN_DEPTH + 1);

  typedef struct packed {
    logic [11:0]       addr;
    logic [3:0]        first_be;
    logic [3:0]        last_be;
    logic [LEN_W:0]    dwords;
    logic [15:0]       requester_id;
    logic [7:0]        tag;
    logic              ro;
    logic              ido;
    logic [PORT_W-1:0] port;
    logic              ur;
  } plan_t;

  typedef struct packed {
    logic [2:0]              status;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [6:0]              lower_addr;
    logic [7:0]              dwords;
    logic [1:0]              lane;
    logic [5:0]              chunks;
    logic [15:0]             requester_id;
    logic [7:0]              tag;
    logic                    ro;
    logic                    ido;
    logic [PORT_W-1:0]       port;
    wk_mps_e                 split;
  } desc_t;

  // reads whose bursts have been issued, oldest first
  plan_t                       plan_in;
  logic                        plan_in_ready;
  logic                        plan_push;
  logic                        head_valid;
  logic                        head_pop;
  plan_t                       head;
  logic         [ PLANS_W-1:0] reads_q;
  logic         [  PORT_W-1:0] reads_port_q;
  logic                        read_done;

  // read being cut into completions
  logic                        busy_q;
  logic                        aborted_q;
  logic         [ BYTES_W-1:0] cur_q;
  logic         [ BYTES_W-1:0] end_q;
  logic         [ BYTES_W-1:0] first_byte_q;
  logic         [ BYTES_W-1:0] total_q;
  logic         [         8:0] beats_left_q;
  logic         [         5:0] chunk_q;
  logic         [         6:0] lower_addr_q;
  logic                        first_cpl_q;
  logic         [        15:0] requester_id_q;
  logic         [         7:0] tag_q;
  logic                        ro_q;
  logic                        ido_q;
  logic         [  PORT_W-1:0] port_q;
  wk_mps_e                     split_q;
  logic                        rcb_q;

  logic         [         1:0] first_skip;
  logic         [         1:0] last_skip;
  logic         [ BYTES_W-1:0] plan_total;
  logic         [         8:0] plan_beats;
  wk_mps_e                     plan_split;
  logic                        plan_rcb;
  logic         [   BYTES_W:0] reach;
  logic         [ BYTES_W-1:0] boundary;
  logic         [ BYTES_W-1:0] cpl_end;
  logic         [         5:0] cpl_chunks;
  logic                        r_take;
  logic                        r_error;
  logic                        cpl_complete;
  logic                        ur_push;
  desc_t                       desc_in;
  logic                        desc_push;
  logic                        desc_in_ready;
  logic                        data_in_ready;
  logic                        data_push;

  // emitter
  logic                        desc_valid;
  logic                        desc_pop;
  desc_t                       desc;
  logic                        data_valid;
  logic                        data_pop;
  logic         [  BEAT_W-1:0] data_head;
  logic         [  BEAT_W-1:0] prev_q;
  logic                        cpl_valid;
  logic                        cpl_ready;
  logic         [  BEAT_W-1:0] cpl_data;
  logic                        cpl_sop;
  logic                        cpl_eop;
  logic         [NBYTES_W-1:0] cpl_nbytes;
  wk_tlp_meta_t                cpl_meta;
  logic         [         5:0] out_beat_q;
  logic         [         5:0] out_beats;
  logic                        need_chunk;
  logic                        drain_q;

  // AXI returns data in AR order only within one ID, and each root port has
  // its own ARID, so reads of another port wait until no read is outstanding.
  assign plan_ready = plan_in_ready && (plan_ur || reads_q == '0 || reads_port_q == plan_port);
  assign plan_push  = plan_valid && plan_ready;

  always_comb begin
    plan_in              = '0;
    plan_in.addr         = plan_addr;
    plan_in.first_be     = plan_first_be;
    plan_in.last_be      = plan_last_be;
    plan_in.dwords       = plan_dwords;
    plan_in.requester_id = plan_requester_id;
    plan_in.tag          = plan_tag;
    plan_in.ro           = plan_ro;
    plan_in.ido          = plan_ido;
    plan_in.port         = plan_port;
    plan_in.ur           = plan_ur;
  end

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH($bits(plan_t)),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_push),
      .in_ready (plan_in_ready),
      .in_data  (plan_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign read_done = r_take && beats_left_q == 9'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_q      <= '0;
      reads_port_q <= '0;
    end else begin
      reads_q <= reads_q + PLANS_W'(plan_push && !plan_ur) - PLANS_W'(read_done);
      if (plan_push && !plan_ur) reads_port_q <= plan_port;
    end
  end

  // byte count of the whole read from its byte enables
  always_comb begin
    first_skip = low_skip(head.first_be);
    last_skip = high_skip((head.dwords == (LEN_W + 1)'(1)) ? head.first_be : head.last_be);
    plan_total = {head.dwords, 2'b00} - BYTES_W'(first_skip) - BYTES_W'(last_skip);
    plan_beats = 9'((({1'b0, head.addr} + {head.dwords, 2'b00} - 13'd1) >> 4) -
        13'(head.addr[11:4])) + 9'd1;
    plan_split = (head.port < PORT_W'(NUM_ROOT_PORTS)) ? mps[head.port[2:0]] : MPS_128;
    plan_rcb = (head.port < PORT_W'(NUM_ROOT_PORTS)) ? rcb_128[head.port[2:0]] : 1'b0;
  end

  assign head_pop = head_valid && !busy_q && desc_in_ready;
  assign ur_push  = head_pop && head.ur;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (head_pop && !head.ur) begin
      busy_q <= 1'b1;
    end else if (read_done) begin
      busy_q <= 1'b0;
    end
  end

  // A remainder that fits the payload size of the requester's port goes whole.
  // Otherwise the first completion ends at the last completion boundary within
  // one payload size of its first dword, and every later one is a whole payload
  // size long.
  always_comb begin
    unique case (split_q)
      MPS_512: reach = {1'b0, cur_q} + (BYTES_W + 1)'(512);
      MPS_256: reach = {1'b0, cur_q} + (BYTES_W + 1)'(256);
      default: reach = {1'b0, cur_q} + (BYTES_W + 1)'(128);
    endcase
    boundary = reach[BYTES_W-1:0];
    if (first_cpl_q) boundary[6:0] = rcb_q ? 7'd0 : {reach[6], 6'd0};
    cpl_end    = (reach < {1'b0, end_q}) ? boundary : end_q;
    cpl_chunks = 6'(((cpl_end - 1'b1) >> 4) - (cur_q >> 4)) + 6'd1;
  end

  assign m_axi_rready = rst_n && busy_q && (aborted_q || (data_in_ready && desc_in_ready));
  assign r_take       = m_axi_rvalid && m_axi_rready;
  assign r_error      = m_axi_rresp[1];
  assign data_push    = r_take && !aborted_q && !r_error;
  assign cpl_complete = data_push && chunk_q == cpl_chunks - 1'b1;
  assign desc_push    = ur_push || (r_take && !aborted_q && (r_error || cpl_complete));

  always_comb begin
    desc_in              = '0;
    desc_in.requester_id = requester_id_q;
    desc_in.tag          = tag_q;
    desc_in.ro           = ro_q;
    desc_in.ido          = ido_q;
    desc_in.port         = port_q;
    desc_in.split        = split_q;
    desc_in.lower_addr   = first_cpl_q ? lower_addr_q : cur_q[6:0];
    desc_in.byte_count   = BYTE_COUNT_W'(first_cpl_q ? total_q : total_q - (cur_q - first_byte_q));
    desc_in.lane         = cur_q[3:2];
    if (r_error) begin
      desc_in.status = (m_axi_rresp == RESP_DECERR) ? CPL_UR : CPL_CA;
      desc_in.chunks = chunk_q;
    end else begin
      desc_in.status = CPL_SC;
      desc_in.dwords = 8'((cpl_end - cur_q) >> 2);
      desc_in.chunks = cpl_chunks;
    end
    if (ur_push) begin
      desc_in              = '0;
      desc_in.status       = CPL_UR;
      desc_in.byte_count   = BYTE_COUNT_W'(4);
      desc_in.requester_id = head.requester_id;
      desc_in.tag          = head.tag;
      desc_in.ro           = head.ro;
      desc_in.ido          = head.ido;
      desc_in.port         = head.port;
      desc_in.split        = plan_split;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && !head.ur) begin
      aborted_q      <= 1'b0;
      cur_q          <= {1'b0, head.addr};
      end_q          <= {1'b0, head.addr} + {head.dwords, 2'b00};
      first_byte_q   <= {1'b0, head.addr} + BYTES_W'(first_skip);
      total_q        <= plan_total;
      beats_left_q   <= plan_beats;
      chunk_q        <= '0;
      lower_addr_q   <= {head.addr[6:2], first_skip};
      first_cpl_q    <= 1'b1;
      requester_id_q <= head.requester_id;
      tag_q          <= head.tag;
      ro_q           <= head.ro;
      ido_q          <= head.ido;
      port_q         <= head.port;
      split_q        <= plan_split;
      rcb_q          <= plan_rcb;
    end else if (r_take) begin
      beats_left_q <= beats_left_q - 1'b1;
      if (!aborted_q && r_error) begin
        aborted_q <= 1'b1;
      end else if (cpl_complete) begin
        chunk_q     <= '0;
        cur_q       <= cpl_end;
        first_cpl_q <= 1'b0;
      end else if (data_push) begin
        chunk_q <= chunk_q + 1'b1;
      end
    end
  end

  // completion data waits here until the whole completion is known good
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push),
      .in_ready (data_in_ready),
      .in_data  (m_axi_rdata),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    ()
  );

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
  /* verilator lint_on PINCONNECTEMPTY */

  // completion tlps, with the data shifted behind the three header dwords
  assign out_beats  = (desc.dwords == '0) ? 6'd1 : 6'((9'(desc.dwords) + 9'd6) >> 2);
  assign need_chunk = desc.dwords != '0 && out_beat_q < desc.chunks;

  assign cpl_valid  = desc_valid && !drain_q && (!need_chunk || data_valid);
  assign cpl_sop    = out_beat_q == '0;
  assign cpl_eop    = out_beat_q == out_beats - 1'b1;
  assign cpl_nbytes = end_bytes(2'd3 + desc.dwords[1:0]);
  assign cpl_meta   = host_meta(desc.port, CLS_CPL, desc.ro, desc.ido, desc.split);

  always_comb begin
    logic [BEAT_W-1:0] header;
    header = cpl_hdr(
      desc.status,
      desc.byte_count,
      desc.requester_id,
      desc.tag,
      desc.lower_addr,
      desc.ro,
      desc.ido,
      LEN_W'(desc.dwords)
    );
    cpl_data =
        dw_window({need_chunk ? data_head : '0, cpl_sop ? '0 : prev_q}, 3'(desc.lane) + 3'd1);
    if (cpl_sop) cpl_data[95:0] = header[95:0];
    err_hdr = header;
  end

  assign err_abort = cpl_valid && cpl_ready && cpl_sop && desc.status == CPL_CA;
  assign err_unsupported = cpl_valid && cpl_ready && cpl_sop && desc.status == CPL_UR;

  // An error completion carries no data, so the beats taken before the
  // error are dropped after its header has gone.
  assign data_pop = (cpl_valid && cpl_ready && need_chunk) || (drain_q && data_valid);
  assign desc_pop = (cpl_valid && cpl_ready && cpl_eop &&
                     (desc.dwords != '0 || desc.chunks == '0)) ||
      (drain_q && data_valid && out_beat_q == desc.chunks - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q <= '0;
      drain_q    <= 1'b0;
    end else if (desc_pop) begin
      out_beat_q <= '0;
      drain_q    <= 1'b0;
    end else if (cpl_valid && cpl_ready) begin
      if (desc.dwords == '0) begin
        drain_q    <= 1'b1;
        out_beat_q <= '0;
      end else begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end else if (drain_q && data_valid) begin
      out_beat_q <= out_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_valid && cpl_ready && need_chunk) prev_q <= data_head;
  end

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH(BEAT_W + 2 + NBYTES_W + $bits(wk_tlp_meta_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_valid),
      .in_ready (cpl_ready),
      .in_data  ({cpl_data, cpl_sop, cpl_eop, cpl_nbytes, cpl_meta}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_data, out_sop, out_eop, out_nbytes, out_meta}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
