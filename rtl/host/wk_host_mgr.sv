module wk_host_mgr
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // initialization of the block has ended
    input logic enable,

    // tlps released at output 8
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic         [BEAT_W-1:0] in_data,
    input  logic                      in_sop,
    input  logic                      in_eop,
    // the class and the source input are all of the sideband that the header does not repeat
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_tlp_meta_t              in_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    // room for another read request
    output logic np_room,

    // inputs closed by containment or a port reset, and the cycle each closes
    input logic [NUM_PORTS-1:0] blocked,
    input logic [NUM_PORTS-1:0] epoch_event,

    // axi4 manager write channels and read address channel
    output logic [AXI_MGR_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [AXI_MGR_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [AXI_MGR_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,

    // completions of cpu requests, with the writes of their input they wait for
    output logic                   cpl_valid,
    input  logic                   cpl_ready,
    output logic [     BEAT_W-1:0] cpl_data,
    output logic                   cpl_sop,
    output logic                   cpl_eop,
    output logic [     PORT_W-1:0] cpl_src,
    output logic                   cpl_ido,
    output logic [            1:0] cpl_hash,
    output logic [ORDER_SEQ_W-1:0] cpl_snap,

    // writes of each input answered so far
    output logic [NUM_PORTS-1:0][ ORDER_SEQ_W-1:0]                  b_seq,
    output logic [NUM_PORTS-1:0][ORDER_HASHES-1:0][ORDER_SEQ_W-1:0] b_seq_hash,

    // inbound reads as their first burst issues, and requests answered ur
    output logic         plan_valid,
    input  logic         plan_ready,
    output wk_dma_plan_t plan,

    output logic err_write_slverr,
    output logic err_write_decerr,

    // read requests dropped as stale before ar, and b responses of stale writes
    output logic stale_read,
    output logic stale_b
);

  localparam int DEPTH_W = $clog2(MGR_WRITE_DEPTH);
  localparam int NP_DEPTH = 24;
  // Output 8 may have sent up to 10 requests of earlier units, and a packed
  // unit holds up to 4, when it sees room, so all 14 must still fit.
  localparam int NP_ROOM = NP_DEPTH - 14;
  localparam int NP_COUNT_W = $clog2(NP_DEPTH + 1);
  localparam int NP_INDEX_W = $clog2(NP_DEPTH);
  // Release stamps order the heads. A read that waits while 256 later reads
  // pass it wraps round and only loses its place among the heads.
  localparam int NP_STAMP_W = 8;

  typedef enum logic [1:0] {
    ROUTE_WRITE,
    ROUTE_DROP,
    ROUTE_CPL
  } route_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [LEN_W:0]         dwords;
    logic [3:0]             first_be;
    logic [3:0]             last_be;
    logic [15:0]            requester_id;
    logic [7:0]             tag;
    logic                   ro;
    logic                   ido;
    logic [PORT_W-1:0]      port;
    logic [1:0]             hash;
    logic [ORDER_SEQ_W-1:0] snap;
    logic                   ur;
    logic                   stale;
  } np_t;

  logic                                                             live_q;

  // tlps from output 8, one register stage in
  logic                                                             f_valid;
  logic                                                             f_ready;
  logic      [    BEAT_W-1:0]                                       f_data;
  logic                                                             f_sop;
  logic                                                             f_eop;
  wk_class_e                                                        f_cls;

  // writes of each input not yet answered by b
  logic      [ NUM_PORTS-1:0][MGR_WRITE_DEPTH-1:0][            1:0] hash_q;
  logic      [ NUM_PORTS-1:0][        DEPTH_W-1:0]                  hash_head_q;
  logic      [ NUM_PORTS-1:0][        DEPTH_W-1:0]                  hash_tail_q;
  logic      [ NUM_PORTS-1:0][          DEPTH_W:0]                  hash_count_q;
  logic      [ NUM_PORTS-1:0][    ORDER_SEQ_W-1:0]                  w_seq_q;
  logic      [ NUM_PORTS-1:0][    ORDER_SEQ_W-1:0]                  b_seq_q;
  logic      [ NUM_PORTS-1:0][   ORDER_HASHES-1:0][ORDER_SEQ_W-1:0] w_seq_hash_q;
  logic      [ NUM_PORTS-1:0][   ORDER_HASHES-1:0][ORDER_SEQ_W-1:0] b_seq_hash_q;
  logic      [ NUM_PORTS-1:0][          DEPTH_W:0]                  stale_b_q;
  logic      [    PORT_W-1:0]                                       b_port;
  logic      [           1:0]                                       b_hash;
  logic                                                             b_take;

  // demultiplexer
  route_e                                                           route_q;
  logic      [          15:0]                                       src_id;
  logic      [    PORT_W-1:0]                                       src;
  logic      [           2:0]                                       fmt;
  logic      [           4:0]                                       kind;
  route_e                                                           route;
  logic                                                             mem_write;
  logic                                                             mem_read;
  logic      [           1:0]                                       hash;
  logic                                                             take;
  logic                                                             write_take;
  logic                                                             np_push;
  logic      [NP_COUNT_W-1:0]                                       np_count_q;
  logic                                                             np_in_ready;
  np_t                                                              np_in;

  // one list of waiting reads per input in a shared pool of entries
  np_t       [  NP_DEPTH-1:0]                                       np_entry_q;
  logic      [  NP_DEPTH-1:0][     NP_INDEX_W-1:0]                  np_next_q;
  logic      [  NP_DEPTH-1:0]                                       np_used_q;
  logic      [  NP_DEPTH-1:0]                                       np_stale_q;
  logic      [ NUM_PORTS-1:0][     NP_INDEX_W-1:0]                  np_head_q;
  logic      [ NUM_PORTS-1:0][     NP_INDEX_W-1:0]                  np_tail_q;
  logic      [ NUM_PORTS-1:0][     NP_COUNT_W-1:0]                  np_len_q;
  logic      [NP_INDEX_W-1:0]                                       np_free;
  logic                                                             np_free_found;
  logic      [  NP_DEPTH-1:0][     NP_STAMP_W-1:0]                  np_stamp_q;
  logic      [NP_STAMP_W-1:0]                                       np_next_stamp_q;
  logic      [ NUM_PORTS-1:0]                                       np_go;
  logic      [    PORT_W-1:0]                                       np_pick;
  logic                                                             np_pick_found;
  logic      [    PORT_W-1:0]                                       np_pick_q;
  logic                                                             np_pick_valid_q;
  logic                                                             np_load;

  // write engine
  logic                                                             we_busy_q;
  logic                                                             we_flush_q;
  logic      [    BEAT_W-1:0]                                       we_hold_q;
  logic      [           5:0]                                       we_beat_q;
  logic      [           5:0]                                       we_wbeats_q;
  logic      [           2:0]                                       we_shift_q;
  logic      [           1:0]                                       we_lane_q;
  logic      [           7:0]                                       we_dwords_q;
  logic      [           3:0]                                       we_first_be_q;
  logic      [           3:0]                                       we_last_be_q;
  logic                                                             we_ready;
  logic                                                             aw_valid;
  logic                                                             w_valid;
  logic                                                             ar_valid;
  logic                                                             w_push;
  logic                                                             w_in_ready;
  logic                                                             aw_in_ready;
  logic      [AXI_DATA_W-1:0]                                       w_data;
  logic      [AXI_STRB_W-1:0]                                       w_strb;
  logic                                                             w_last;
  // the two low address bits of a request are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [AXI_ADDR_W-1:0]                                       hdr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       LEN_W:0]                                       hdr_dwords;
  logic      [           2:0]                                       hdr_dw;
  logic      [           5:0]                                       wbeats;

  // read issue
  logic                                                             np_valid;
  logic                                                             np_pop;
  np_t                                                              np;
  logic                                                             np_order_ok;
  logic                                                             np_stale;
  logic                                                             second_q;
  logic      [           8:0]                                       chunks;
  logic      [           8:0]                                       first_chunks;
  logic                                                             ar_push;
  logic                                                             ar_in_ready;
  logic      [AXI_ADDR_W-1:0]                                       ar_addr;
  logic      [           7:0]                                       ar_len;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= enable;
  end

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH(BEAT_W + 2 + $bits(wk_class_e) + PORT_W),
      .DEPTH(2)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_data, in_sop, in_eop, in_meta.cls, in_meta.src}),
      .out_valid(f_valid),
      .out_ready(f_ready),
      .out_data ({f_data, f_sop, f_eop, f_cls, src}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fmt       = tlp_fmt(f_data);
  assign kind      = tlp_type(f_data);
  assign mem_write = fmt[1] && !fmt[2] && kind == TYPE_MEM;
  assign mem_read  = !fmt[1] && !fmt[2] && kind == TYPE_MEM;
  assign src_id    = (f_cls == CLS_CPL) ? cpl_completer_id(f_data) : tlp_requester_id(f_data);

  always_comb begin
    unique case (f_cls)
      CLS_P:   route = mem_write ? ROUTE_WRITE : ROUTE_DROP;
      CLS_CPL: route = ROUTE_CPL;
      default: route = ROUTE_DROP;
    endcase
  end

  // order hash of the requester, or of the completer of a completion
  assign hash = order_hash(src_id);

  // one beat per cycle
  always_comb begin
    take = 1'b0;
    if (f_valid && live_q) begin
      if (f_sop) begin
        if (f_cls == CLS_NP) take = np_in_ready;
        else if (route == ROUTE_WRITE)
          take = we_ready && aw_in_ready && hash_count_q[src] != (DEPTH_W + 1)'(MGR_WRITE_DEPTH);
        else if (route == ROUTE_CPL) take = cpl_ready;
        else take = 1'b1;
      end else begin
        unique case (route_q)
          ROUTE_WRITE: take = we_ready;
          ROUTE_CPL: take = cpl_ready;
          default: take = 1'b1;
        endcase
      end
    end
  end

  assign f_ready = take;
  assign write_take = take && (f_sop ? route == ROUTE_WRITE && f_cls != CLS_NP :
                                       route_q == ROUTE_WRITE);
  assign cpl_valid  = rst_n && f_valid && live_q &&
      (f_sop ? (route == ROUTE_CPL && f_cls == CLS_CPL) : route_q == ROUTE_CPL);
  assign cpl_data = f_data;
  assign cpl_sop = f_sop;
  assign cpl_eop = f_eop;
  assign cpl_src = src;
  assign cpl_ido = tlp_ido(f_data);
  assign cpl_hash = hash;
  assign cpl_snap = tlp_ido(f_data) ? w_seq_hash_q[src][hash] : w_seq_q[src];
  assign b_seq = b_seq_q;
  assign b_seq_hash = b_seq_hash_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_q <= ROUTE_DROP;
    end else if (take && f_sop) begin
      route_q <= (f_cls == CLS_NP) ? ROUTE_DROP : route;
    end
  end

  // non-posted requests wait in their own queue
  always_comb begin
    np_in = '0;
    np_in.addr = tlp_address(f_data);
    np_in.dwords = (tlp_length(f_data) == '0) ?
        (LEN_W + 1)'(1024) : (LEN_W + 1)'(tlp_length(f_data));
    np_in.first_be = tlp_first_be(f_data);
    np_in.last_be = tlp_last_be(f_data);
    np_in.requester_id = tlp_requester_id(f_data);
    np_in.tag = tlp_tag(f_data);
    np_in.ro = tlp_ro(f_data);
    np_in.ido = tlp_ido(f_data);
    np_in.port = src;
    np_in.hash = hash;
    np_in.snap = tlp_ido(f_data) ? w_seq_hash_q[src][hash] : w_seq_q[src];
    np_in.ur = !mem_read;
    np_in.stale = blocked[src];
  end

  assign np_push = take && f_sop && f_cls == CLS_NP;

  // output 8 starts a read only while the reads already on their way fit
  assign np_room = rst_n && np_count_q <= NP_COUNT_W'(NP_ROOM);

  always_comb begin
    np_free = '0;
    np_free_found = 1'b0;
    for (int entry = NP_DEPTH - 1; entry >= 0; entry--) begin
      if (!np_used_q[entry]) begin
        np_free = NP_INDEX_W'(entry);
        np_free_found = 1'b1;
      end
    end
  end

  assign np_in_ready = rst_n && np_free_found;

  // An input may send its head read once every write taken before it from
  // that input has its b, or at once when the read is stale. Of those heads
  // the one released first goes, so reads leave in release order until one
  // waits for its own writes, and then the reads of other inputs pass it.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [ NP_INDEX_W-1:0] head;
      logic [ORDER_SEQ_W-1:0] gap;
      head = np_head_q[port];
      gap = np_entry_q[head].ido ?
          (b_seq_hash_q[port][np_entry_q[head].hash] - np_entry_q[head].snap) :
          (b_seq_q[port] - np_entry_q[head].snap);
      np_go[port] = np_len_q[port] != '0 && (np_stale_q[head] || !gap[ORDER_SEQ_W-1]);
    end
  end

  // The oldest head is found by a tree of comparisons and registered, and the
  // read is loaded from it in the next cycle. A head that may go keeps that
  // right until it is loaded, and a load is followed by at least one cycle
  // with a read being sent, so the registered choice is never out of date.
  always_comb begin
    logic [15:0] valid;
    logic [15:0][NP_STAMP_W-1:0] age;
    logic [15:0][PORT_W-1:0] leaf_port;
    for (int leaf = 0; leaf < 16; leaf++) begin
      valid[leaf]     = 1'b0;
      age[leaf]       = '0;
      leaf_port[leaf] = PORT_W'(leaf);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      valid[port] = np_go[port];
      age[port]   = np_next_stamp_q - np_stamp_q[np_head_q[port]];
    end
    for (int level = 0; level < 4; level++) begin
      for (int node = 0; node < (8 >> level); node++) begin
        logic right;
        right           = valid[2*node+1] && (!valid[2*node] || age[2*node+1] > age[2*node]);
        valid[node]     = valid[2*node] || valid[2*node+1];
        age[node]       = right ? age[2*node+1] : age[2*node];
        leaf_port[node] = right ? leaf_port[2*node+1] : leaf_port[2*node];
      end
    end
    np_pick_found = valid[0];
    np_pick       = leaf_port[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_pick_valid_q <= 1'b0;
    end else begin
      np_pick_valid_q <= np_pick_found && !np_load;
    end
  end

  always_ff @(posedge clk) begin
    np_pick_q <= np_pick;
  end

  assign np_load = rst_n && !np_valid && np_pick_valid_q;

  // lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_used_q <= '0;
      np_len_q <= '0;
      np_head_q <= '0;
      np_tail_q <= '0;
      np_count_q <= '0;
      np_next_stamp_q <= '0;
    end else begin
      if (np_push) np_used_q[np_free] <= 1'b1;
      if (np_load) np_used_q[np_head_q[np_pick_q]] <= 1'b0;
      np_count_q <= np_count_q + NP_COUNT_W'(np_push) - NP_COUNT_W'(np_pop);
      if (np_push) np_next_stamp_q <= np_next_stamp_q + 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic pushing;
        logic popping;
        pushing = np_push && src == PORT_W'(port);
        popping = np_load && np_pick_q == PORT_W'(port);
        np_len_q[port] <= np_len_q[port] + NP_COUNT_W'(pushing) - NP_COUNT_W'(popping);
        if (pushing) np_tail_q[port] <= np_free;
        if (pushing && (np_len_q[port] == '0 || (np_len_q[port] == NP_COUNT_W'(1) && popping))) begin
          np_head_q[port] <= np_free;
        end else if (popping) begin
          np_head_q[port] <= np_next_q[np_head_q[port]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (np_push) np_entry_q[np_free] <= np_in;
    if (np_push) np_stamp_q[np_free] <= np_next_stamp_q;
    if (np_push && np_len_q[src] != '0) np_next_q[np_tail_q[src]] <= np_free;
  end

  // every waiting read of an input that closes becomes stale
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_stale_q <= '0;
    end else begin
      for (int entry = 0; entry < NP_DEPTH; entry++) begin
        if (np_push && np_free == NP_INDEX_W'(entry)) begin
          np_stale_q[entry] <= np_in.stale;
        end else if (np_used_q[entry] && np_entry_q[entry].port < PORT_W'(NUM_PORTS) &&
                     epoch_event[np_entry_q[entry].port]) begin
          np_stale_q[entry] <= 1'b1;
        end
      end
    end
  end

  // the read being sent, taken from the head of its input's list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_valid <= 1'b0;
    end else if (np_load) begin
      np_valid <= 1'b1;
    end else if (np_pop) begin
      np_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (np_load) begin
      np       <= np_entry_q[np_head_q[np_pick_q]];
      np.stale <= np_stale_q[np_head_q[np_pick_q]] || epoch_event[np_pick_q];
    end else if (np_valid && epoch_event[np.port]) begin
      np.stale <= 1'b1;
    end
  end

  // writes answered and outstanding per input
  assign m_axi_bready = rst_n && live_q;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign b_port = (m_axi_bid > AXI_MGR_ID_W'(HOST_PORT)) ? PORT_W'(HOST_PORT) : PORT_W'(m_axi_bid);
  assign b_hash = hash_q[b_port][hash_head_q[b_port]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_head_q  <= '0;
      hash_tail_q  <= '0;
      hash_count_q <= '0;
      w_seq_q      <= '0;
      b_seq_q      <= '0;
      w_seq_hash_q <= '0;
      b_seq_hash_q <= '0;
    end else begin
      if (write_take && f_sop) begin
        hash_tail_q[src]        <= hash_tail_q[src] + 1'b1;
        w_seq_q[src]            <= w_seq_q[src] + 1'b1;
        w_seq_hash_q[src][hash] <= w_seq_hash_q[src][hash] + 1'b1;
      end
      if (b_take && hash_count_q[b_port] != '0) begin
        hash_head_q[b_port]          <= hash_head_q[b_port] + 1'b1;
        b_seq_q[b_port]              <= b_seq_q[b_port] + 1'b1;
        b_seq_hash_q[b_port][b_hash] <= b_seq_hash_q[b_port][b_hash] + 1'b1;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        hash_count_q[port] <= hash_count_q[port] +
            (DEPTH_W + 1)'(write_take && f_sop && src == PORT_W'(port)) -
            (DEPTH_W + 1)'(b_take && hash_count_q[b_port] != '0 && b_port == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_take && f_sop) hash_q[src][hash_tail_q[src]] <= hash;
  end

  assign err_write_slverr = b_take && m_axi_bresp == RESP_SLVERR;
  assign err_write_decerr = b_take && m_axi_bresp == RESP_DECERR;

  // The writes of an input outstanding when it closes are stale. Their b
  // responses still advance the write order of the input, and are counted.
  assign stale_b = b_take && stale_b_q[b_port] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_b_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic answered;
        answered = b_take && hash_count_q[b_port] != '0 && b_port == PORT_W'(port);
        if (epoch_event[port]) begin
          stale_b_q[port] <= hash_count_q[port] - (DEPTH_W + 1)'(answered);
        end else if (answered && stale_b_q[port] != '0) begin
          stale_b_q[port] <= stale_b_q[port] - 1'b1;
        end
      end
    end
  end

  // write engine, one w beat for each tlp beat after the header and one more at the end
  assign hdr_addr = tlp_address(f_data);
  assign hdr_dwords = (tlp_length(
      f_data
  ) == '0) ? (LEN_W + 1)'(1024) : (LEN_W + 1)'(tlp_length(
      f_data
  ));
  assign hdr_dw = fmt[0] ? 3'd4 : 3'd3;
  assign wbeats = 6'(((LEN_W + 1)'(hdr_addr[3:2]) + hdr_dwords + (LEN_W + 1)'(3)) >> 2);

  assign we_ready = f_sop ? !we_busy_q : (we_busy_q && !we_flush_q && w_in_ready);
  assign w_push   = (write_take && !f_sop && we_beat_q < we_wbeats_q) ||
      (we_flush_q && w_in_ready && we_beat_q < we_wbeats_q);

  always_comb begin
    logic [7:0] position;
    logic [7:0] dword;
    w_data = dw_window({we_flush_q ? '0 : f_data, we_hold_q}, we_shift_q);
    w_last = we_beat_q == we_wbeats_q - 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      position = {we_beat_q, 2'(lane)};
      dword    = position - 8'(we_lane_q);
      if (position < 8'(we_lane_q) || dword >= we_dwords_q) begin
        w_strb[4*lane+:4] = 4'h0;
      end else if (dword == '0) begin
        w_strb[4*lane+:4] = we_first_be_q;
      end else if (dword == we_dwords_q - 1'b1) begin
        w_strb[4*lane+:4] = we_last_be_q;
      end else begin
        w_strb[4*lane+:4] = 4'hF;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      we_busy_q  <= 1'b0;
      we_flush_q <= 1'b0;
    end else begin
      if (write_take && f_sop) begin
        we_busy_q  <= 1'b1;
        we_flush_q <= f_eop;
      end else if (write_take && f_eop) begin
        we_flush_q <= 1'b1;
      end else if (we_flush_q && (w_in_ready || we_beat_q >= we_wbeats_q)) begin
        we_busy_q  <= 1'b0;
        we_flush_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) we_hold_q <= f_data;
    if (write_take && f_sop) begin
      we_beat_q     <= '0;
      we_wbeats_q   <= wbeats;
      we_shift_q    <= hdr_dw - 3'(hdr_addr[3:2]);
      we_lane_q     <= hdr_addr[3:2];
      we_dwords_q   <= 8'(hdr_dwords);
      we_first_be_q <= tlp_first_be(f_data);
      we_last_be_q  <= (hdr_dwords == (LEN_W + 1)'(1)) ? tlp_first_be(f_data) : tlp_last_be(f_data);
    end else if (w_push) begin
      we_beat_q <= we_beat_q + 1'b1;
    end
  end

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH(AXI_MGR_ID_W + AXI_ADDR_W + 8),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_take && f_sop),
      .in_ready (aw_in_ready),
      .in_data  ({AXI_MGR_ID_W'(src), hdr_addr[AXI_ADDR_W-1:4], 4'd0, 8'(wbeats - 1'b1)}),
      .out_valid(aw_valid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen}),
      .count    ()
  );

  wk_fifo #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1),
      .DEPTH(2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({w_data, w_strb, w_last}),
      .out_valid(w_valid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_awvalid = rst_n && aw_valid;
  assign m_axi_wvalid  = rst_n && w_valid;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = BURST_INCR;

  // Reads leave the queue once every write taken before them from their
  // input has its b, or only those of the same id hash under IDO.
  always_comb begin
    logic [ORDER_SEQ_W-1:0] gap;
    gap = np.ido ? (b_seq_hash_q[np.port][np.hash] - np.snap) : (b_seq_q[np.port] - np.snap);
    np_order_ok = !gap[ORDER_SEQ_W-1];
  end

  // bursts end at 4 KB, which also keeps them within 256 beats
  assign chunks = 9'(((13'(np.addr[11:0]) + {np.dwords, 2'b00} - 13'd1) >> 4) - 13'(np.addr[11:4])) +
      9'd1;
  assign first_chunks = 9'd256 - 9'(np.addr[11:4]);
  assign ar_addr      = second_q ? {np.addr[AXI_ADDR_W-1:12] + 1'b1, 12'd0} :
      {np.addr[AXI_ADDR_W-1:4], 4'd0};
  assign ar_len       = second_q ? 8'(chunks - first_chunks - 1'b1) :
      8'(((chunks > first_chunks) ? first_chunks : chunks) - 1'b1);

  // A read taken while its input was closed, or waiting when it closed, is
  // dropped here without a burst or a completion.
  assign np_stale = !second_q && np.stale;
  assign stale_read = np_valid && np_stale;

  assign ar_push = np_valid && !np_stale && np_order_ok && !np.ur && ar_in_ready &&
      (second_q || plan_ready);
  assign np_pop = np_valid && (np_stale || (np_order_ok && (np.ur ? plan_ready :
      (ar_push && (second_q || chunks <= first_chunks)))));
  assign plan_valid = np_valid && !np_stale && np_order_ok && !second_q && (np.ur || ar_in_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) second_q <= 1'b0;
    else if (ar_push) second_q <= !second_q && chunks > first_chunks;
  end

  // the fill level of this fifo is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .WIDTH(AXI_ADDR_W + 8 + AXI_MGR_ID_W),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (ar_in_ready),
      .in_data  ({ar_addr, ar_len, MGR_READ_ID + AXI_MGR_ID_W'(np.port)}),
      .out_valid(ar_valid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_araddr, m_axi_arlen, m_axi_arid}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_arvalid = rst_n && ar_valid;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = BURST_INCR;

  always_comb begin
    plan              = '0;
    plan.addr         = np.addr[11:0];
    plan.first_be     = np.first_be;
    plan.last_be      = np.last_be;
    plan.dwords       = np.dwords;
    plan.requester_id = np.requester_id;
    plan.tag          = np.tag;
    plan.ro           = np.ro;
    plan.ido          = np.ido;
    plan.port         = np.port;
    plan.ur           = np.ur;
    plan.beats        = BEATS_W'(chunks);
  end

endmodule
