module wk_host_dmard
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // reads as their first burst issues on ar, and requests answered ur
    input  logic         plan_valid,
    output logic         plan_ready,
    input  wk_dma_plan_t plan,

    // settings of each root port
    input wk_mps_e [NUM_ROOT_PORTS-1:0] mps,
    input logic    [NUM_ROOT_PORTS-1:0] rcb_128,
    input logic    [NUM_ROOT_PORTS-1:0] ido_cpl_en,

    // inputs closed by containment or a port reset, and the cycle each closes
    input logic [NUM_PORTS-1:0] blocked,
    input logic [NUM_PORTS-1:0] epoch_event,

    // axi4 manager read data channel
    input  logic [AXI_MGR_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic                    buf_ready,

    // buffer word writes, which the buffer never holds back
    output logic                     wr_valid,
    output logic [DMABUF_ADDR_W-1:0] wr_addr,
    output logic [DMABUF_DATA_W-1:0] wr_data,

    // completions and the buffer beats each one carries
    output logic         cpl_valid,
    input  logic         cpl_ready,
    output logic         cpl_has_desc,
    output wk_dma_desc_t cpl_desc,
    output wk_dma_job_t  cpl_job,

    // the last buffer read of a slot has been issued
    input logic                  read_done_valid,
    input logic [DMA_SLOT_W-1:0] read_done_slot,

    // r beats of stale reads, and beats that belong to no read
    output logic stale_beat,
    output logic stray_beat
);

  localparam int REQUESTERS = NUM_PORTS + 1;
  localparam int UR_REQUESTER = NUM_PORTS;
  localparam int REQ_W = $clog2(REQUESTERS);
  localparam int COUNT_W = DMA_SLOT_W + 1;
  localparam int UR_DEPTH = 2;

  typedef enum logic [1:0] {
    EM_PICK,
    EM_FETCH,
    EM_CUT,
    EM_PUSH
  } em_state_e;

  // slot table, allocated and reclaimed in ring order
  logic         [    DMA_SLOTS-1:0][       PORT_W-1:0] slot_input_q;
  logic         [    DMA_SLOTS-1:0][DMABUF_ADDR_W-1:0] slot_base_q;
  logic         [    DMA_SLOTS-1:0][      BEATS_W-1:0] slot_beats_q;
  logic         [    DMA_SLOTS-1:0][             11:0] slot_addr_q;
  logic         [    DMA_SLOTS-1:0][              3:0] slot_first_be_q;
  logic         [    DMA_SLOTS-1:0][              3:0] slot_last_be_q;
  logic         [    DMA_SLOTS-1:0][          LEN_W:0] slot_dwords_q;
  logic         [    DMA_SLOTS-1:0][             15:0] slot_requester_q;
  logic         [    DMA_SLOTS-1:0][              7:0] slot_tag_q;
  logic         [    DMA_SLOTS-1:0]                    slot_ro_q;
  logic         [    DMA_SLOTS-1:0]                    slot_ido_q;
  wk_mps_e      [    DMA_SLOTS-1:0]                    slot_split_q;
  logic         [    DMA_SLOTS-1:0]                    slot_rcb_q;
  logic         [    DMA_SLOTS-1:0][   DMA_SLOT_W-1:0] slot_next_q;
  logic         [    DMA_SLOTS-1:0]                    stale_q;
  logic         [    DMA_SLOTS-1:0]                    err_q;
  logic         [    DMA_SLOTS-1:0][      BEATS_W-1:0] err_beat_q;
  logic         [    DMA_SLOTS-1:0]                    err_decerr_q;
  logic         [    DMA_SLOTS-1:0]                    arrived_q;
  logic         [    DMA_SLOTS-1:0]                    emitted_q;

  logic         [   DMA_SLOT_W-1:0]                    alloc_slot_q;
  logic         [   DMA_SLOT_W-1:0]                    oldest_q;
  logic         [      COUNT_W-1:0]                    used_q;
  logic         [DMABUF_ADDR_W-1:0]                    alloc_word_q;
  logic         [DMABUF_FREE_W-1:0]                    free_q;
  logic         [    NUM_PORTS-1:0][   DMA_SLOT_W-1:0] tail_q;

  // arrival cursor of each input
  logic         [    NUM_PORTS-1:0][      COUNT_W-1:0] arr_count_q;
  logic         [    NUM_PORTS-1:0][   DMA_SLOT_W-1:0] arr_slot_q;
  logic         [    NUM_PORTS-1:0][      BEATS_W-1:0] arr_index_q;
  logic         [    NUM_PORTS-1:0][      BEATS_W-1:0] arr_beats_q;
  logic         [    NUM_PORTS-1:0][DMABUF_ADDR_W-1:0] arr_word_q;
  logic         [    NUM_PORTS-1:0][       BEAT_W-1:0] hold_q;

  // emission cursor of each input
  logic         [    NUM_PORTS-1:0][      COUNT_W-1:0] em_count_q;
  logic         [    NUM_PORTS-1:0][   DMA_SLOT_W-1:0] em_slot_q;
  logic         [    NUM_PORTS-1:0]                    em_fresh_q;
  logic         [    NUM_PORTS-1:0][      BYTES_W-1:0] em_cur_q;
  logic         [    NUM_PORTS-1:0][      BEATS_W-1:0] em_beat_q;

  // allocation
  logic                                                alloc;
  logic         [       PORT_W-1:0]                    alloc_input;
  logic         [      BEATS_W-1:0]                    alloc_words;
  logic                                                ur_push;
  logic                                                ur_in_ready;
  logic                                                ur_valid;
  logic                                                ur_pop;
  // a request answered ur needs only the fields of its completion
  /* verilator lint_off UNUSEDSIGNAL */
  wk_dma_plan_t                                        ur_plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                ur_closed;
  logic                                                reclaim;

  // r intake
  logic                                                r_valid_q;
  logic         [ AXI_MGR_ID_W-1:0]                    r_id_q;
  logic         [   AXI_DATA_W-1:0]                    r_data_q;
  logic         [              1:0]                    r_resp_q;
  logic                                                r_known;
  logic         [       PORT_W-1:0]                    r_input;
  logic         [   DMA_SLOT_W-1:0]                    r_slot;
  logic         [      BEATS_W-1:0]                    r_index;
  logic                                                r_last;
  logic                                                r_stale;
  logic                                                r_take;
  logic                                                r_next_load;
  logic         [   DMA_SLOT_W-1:0]                    r_next_slot;

  // emitter
  em_state_e                                           em_state_q;
  logic         [   REQUESTERS-1:0]                    ready_q;
  logic         [   REQUESTERS-1:0]                    recent_q;
  logic         [        REQ_W-1:0]                    turn_q;
  logic         [        REQ_W-1:0]                    sel_q;
  logic         [       PORT_W-1:0]                    sel_port;
  logic         [        REQ_W-1:0]                    pick;
  logic                                                pick_valid;
  logic                                                em_push;
  logic                                                em_final;
  logic                                                em_head_load;
  logic         [   DMA_SLOT_W-1:0]                    em_next_slot;

  // fetched slot
  logic         [   DMA_SLOT_W-1:0]                    f_slot_q;
  logic                                                f_ur_q;
  logic         [             11:0]                    f_addr_q;
  logic         [              3:0]                    f_first_be_q;
  logic         [              3:0]                    f_last_be_q;
  logic         [          LEN_W:0]                    f_dwords_q;
  logic         [             15:0]                    f_requester_q;
  logic         [              7:0]                    f_tag_q;
  logic                                                f_ro_q;
  logic                                                f_ido_q;
  logic         [       PORT_W-1:0]                    f_port_q;
  wk_mps_e                                             f_split_q;
  logic                                                f_rcb_q;
  logic                                                f_stale_q;
  logic                                                f_err_q;
  logic         [      BEATS_W-1:0]                    f_err_beat_q;
  logic                                                f_decerr_q;
  logic         [DMABUF_ADDR_W-1:0]                    f_base_q;
  logic         [      BYTES_W-1:0]                    f_cur_q;
  logic                                                f_first_q;
  logic                                                f_closed_q;

  // first cut stage
  logic         [      BYTES_W-1:0]                    c_end_q;
  logic         [      BYTES_W-1:0]                    c_total_q;
  logic         [      BYTES_W-1:0]                    c_first_byte_q;
  logic         [      BYTES_W-1:0]                    c_cpl_end_q;
  logic         [              1:0]                    c_first_skip_q;

  // requests answered ur need no slot
  assign ur_push = plan_valid && plan.ur && ur_in_ready;

  wk_host_mark_fifo #(
      .WIDTH($bits(wk_dma_plan_t)),
      .DEPTH(UR_DEPTH)
  ) u_ur_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (ur_push),
      .in_ready   (ur_in_ready),
      .in_data    (plan),
      .in_port    (plan.port),
      .in_mark    (epoch_event[plan.port]),
      .out_valid  (ur_valid),
      .out_ready  (ur_pop),
      .out_data   (ur_plan),
      .out_mark   (ur_closed),
      .epoch_event(epoch_event)
  );

  // A read reserves a slot and the buffer words of all its beats before its
  // first burst issues, so r never waits for room.
  assign alloc_words = (plan.beats + 1'b1) >> 1;
  assign alloc_input = plan.port;
  assign plan_ready = plan.ur ? ur_in_ready :
      (used_q != COUNT_W'(DMA_SLOTS) && free_q >= DMABUF_FREE_W'(alloc_words));
  assign alloc = plan_valid && plan_ready && !plan.ur;

  assign reclaim = used_q != '0 && arrived_q[oldest_q] && emitted_q[oldest_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_slot_q <= '0;
      oldest_q     <= '0;
      used_q       <= '0;
      alloc_word_q <= '0;
      free_q       <= DMABUF_FREE_W'(DMABUF_WORDS);
    end else begin
      if (alloc) begin
        alloc_slot_q <= alloc_slot_q + 1'b1;
        alloc_word_q <= alloc_word_q + DMABUF_ADDR_W'(alloc_words);
      end
      if (reclaim) oldest_q <= oldest_q + 1'b1;
      used_q <= used_q + COUNT_W'(alloc) - COUNT_W'(reclaim);
      free_q <= free_q - (alloc ? DMABUF_FREE_W'(alloc_words) : '0) +
          (reclaim ? DMABUF_FREE_W'((slot_beats_q[oldest_q] + 1'b1) >> 1) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_input_q[alloc_slot_q] <= alloc_input;
      slot_base_q[alloc_slot_q] <= alloc_word_q;
      slot_beats_q[alloc_slot_q] <= plan.beats;
      slot_addr_q[alloc_slot_q] <= plan.addr;
      slot_first_be_q[alloc_slot_q] <= plan.first_be;
      slot_last_be_q[alloc_slot_q] <= plan.last_be;
      slot_dwords_q[alloc_slot_q] <= plan.dwords;
      slot_requester_q[alloc_slot_q] <= plan.requester_id;
      slot_tag_q[alloc_slot_q] <= plan.tag;
      slot_ro_q[alloc_slot_q] <= plan.ro;
      slot_ido_q[alloc_slot_q]       <= plan.ido &&
          (plan.port < PORT_W'(NUM_ROOT_PORTS)) && ido_cpl_en[plan.port[2:0]];
      slot_split_q[alloc_slot_q]     <= (plan.port < PORT_W'(NUM_ROOT_PORTS)) ?
          mps[plan.port[2:0]] : MPS_128;
      slot_rcb_q[alloc_slot_q] <= (plan.port < PORT_W'(NUM_ROOT_PORTS)) && rcb_128[plan.port[2:0]];
    end
    if (alloc && (arr_count_q[alloc_input] != '0 || em_count_q[alloc_input] != '0)) begin
      slot_next_q[tail_q[alloc_input]] <= alloc_slot_q;
    end
    if (r_take && !r_stale && r_resp_q[1] && !err_q[r_slot]) begin
      err_beat_q[r_slot]   <= r_index;
      err_decerr_q[r_slot] <= r_resp_q == RESP_DECERR;
    end
  end

  // Flags of a slot. Every slot of an input that closes is marked stale, and
  // a read allocated while its input is closed is stale from the start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q   <= '0;
      err_q     <= '0;
      arrived_q <= '0;
      emitted_q <= '0;
    end else begin
      for (int slot = 0; slot < DMA_SLOTS; slot++) begin
        if (slot_input_q[slot] < PORT_W'(NUM_PORTS) && epoch_event[slot_input_q[slot]]) begin
          stale_q[slot] <= 1'b1;
        end
      end
      if (r_take && !r_stale && r_resp_q[1]) err_q[r_slot] <= 1'b1;
      if (r_take && r_last) arrived_q[r_slot] <= 1'b1;
      if (read_done_valid) emitted_q[read_done_slot] <= 1'b1;
      if (alloc) begin
        stale_q[alloc_slot_q]   <= blocked[alloc_input];
        err_q[alloc_slot_q]     <= 1'b0;
        arrived_q[alloc_slot_q] <= 1'b0;
        emitted_q[alloc_slot_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) tail_q <= '0;
    else if (alloc) tail_q[alloc_input] <= alloc_slot_q;
  end

  // r beats, registered, each steered by its id to the arrival cursor of its input
  assign m_axi_rready = rst_n && buf_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= m_axi_rvalid && m_axi_rready;
  end

  always_ff @(posedge clk) begin
    r_id_q   <= m_axi_rid;
    r_data_q <= m_axi_rdata;
    r_resp_q <= m_axi_rresp;
  end

  assign r_input = PORT_W'(r_id_q - MGR_READ_ID);
  assign r_known = r_id_q >= MGR_READ_ID && r_id_q < MGR_READ_ID + AXI_MGR_ID_W'(NUM_PORTS) &&
      arr_count_q[r_input] != '0;
  assign r_take = r_valid_q && r_known;
  assign r_slot = arr_slot_q[r_input];
  assign r_index = arr_index_q[r_input];
  assign r_last = r_index + 1'b1 == arr_beats_q[r_input];
  assign r_stale = stale_q[r_slot];
  assign stale_beat = r_take && r_stale;
  assign stray_beat = r_valid_q && !r_known;

  // Beats pair up into buffer words, the even beat waiting in the hold
  // register of its input.
  always_ff @(posedge clk) begin
    if (!rst_n) wr_valid <= 1'b0;
    else wr_valid <= r_take && !r_stale && (r_index[0] || r_last);
  end

  always_ff @(posedge clk) begin
    wr_addr <= arr_word_q[r_input];
    wr_data <= r_index[0] ? {r_data_q, hold_q[r_input]} : {BEAT_W'(0), r_data_q};
  end

  always_ff @(posedge clk) begin
    if (r_take && !r_index[0]) hold_q[r_input] <= r_data_q;
  end

  // the next read of the input takes over the cursor after a last beat
  assign r_next_load = arr_count_q[r_input] > COUNT_W'(1);
  assign r_next_slot = slot_next_q[r_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arr_count_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        arr_count_q[port] <= arr_count_q[port] +
            COUNT_W'(alloc && alloc_input == PORT_W'(port)) -
            COUNT_W'(r_take && r_last && r_input == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic finishing;
      logic empty_after;
      finishing   = r_take && r_last && r_input == PORT_W'(port);
      empty_after = arr_count_q[port] == '0 || (arr_count_q[port] == COUNT_W'(1) && finishing);
      if (alloc && alloc_input == PORT_W'(port) && empty_after) begin
        arr_slot_q[port]  <= alloc_slot_q;
        arr_index_q[port] <= '0;
        arr_beats_q[port] <= plan.beats;
        arr_word_q[port]  <= alloc_word_q;
      end else if (finishing && r_next_load) begin
        arr_slot_q[port]  <= r_next_slot;
        arr_index_q[port] <= '0;
        arr_beats_q[port] <= slot_beats_q[r_next_slot];
        arr_word_q[port]  <= slot_base_q[r_next_slot];
      end else if (r_take && r_input == PORT_W'(port)) begin
        arr_index_q[port] <= r_index + 1'b1;
        if (r_index[0]) arr_word_q[port] <= arr_word_q[port] + 1'b1;
      end
    end
  end

  // An input is ready when the head read is stale or has failed, when all its
  // beats are in, or when the beats that a completion of one payload size from
  // the current byte can need are in.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [DMA_SLOT_W-1:0] slot;
        logic arriving;
        logic [BEATS_W:0] reach;
        slot = em_slot_q[port];
        arriving = arr_count_q[port] != '0 && arr_slot_q[port] == slot;
        unique case (slot_split_q[slot])
          MPS_512: reach = {1'b0, em_beat_q[port]} + (BEATS_W + 1)'(33);
          MPS_256: reach = {1'b0, em_beat_q[port]} + (BEATS_W + 1)'(17);
          default: reach = {1'b0, em_beat_q[port]} + (BEATS_W + 1)'(9);
        endcase
        ready_q[port] <= em_count_q[port] != '0 && (stale_q[slot] || err_q[slot] ||
            arrived_q[slot] || (arriving && {1'b0, arr_index_q[port]} >= reach));
      end
      ready_q[UR_REQUESTER] <= ur_valid;
    end
  end

  // round robin over the inputs, skipping the one whose cursor has just moved
  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int step = REQUESTERS - 1; step >= 0; step--) begin
      logic [REQ_W:0] index;
      index = {1'b0, turn_q} + (REQ_W + 1)'(step);
      if (index >= (REQ_W + 1)'(REQUESTERS)) index = index - (REQ_W + 1)'(REQUESTERS);
      if (ready_q[index[REQ_W-1:0]] && !recent_q[index[REQ_W-1:0]]) begin
        pick = index[REQ_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      em_state_q <= EM_PICK;
      turn_q     <= '0;
      recent_q   <= '0;
      sel_q      <= '0;
    end else begin
      recent_q <= '0;
      unique case (em_state_q)
        EM_PICK: begin
          if (pick_valid) begin
            sel_q      <= pick;
            turn_q     <= (pick == REQ_W'(REQUESTERS - 1)) ? '0 : pick + 1'b1;
            em_state_q <= EM_FETCH;
          end
        end
        EM_FETCH: em_state_q <= EM_CUT;
        EM_CUT:   em_state_q <= EM_PUSH;
        EM_PUSH: begin
          if (em_push) begin
            em_state_q <= EM_PICK;
            recent_q[sel_q] <= 1'b1;
          end
        end
        default:  em_state_q <= EM_PICK;
      endcase
    end
  end

  // fetch the head read of the selected input
  assign sel_port = (sel_q < REQ_W'(NUM_PORTS)) ? PORT_W'(sel_q) : '0;

  always_ff @(posedge clk) begin
    if (em_state_q == EM_FETCH) begin
      logic [DMA_SLOT_W-1:0] slot;
      slot = em_slot_q[sel_port];
      f_slot_q <= slot;
      f_ur_q   <= sel_q == REQ_W'(UR_REQUESTER);
      if (sel_q == REQ_W'(UR_REQUESTER)) begin
        f_requester_q <= ur_plan.requester_id;
        f_tag_q <= ur_plan.tag;
        f_ro_q <= ur_plan.ro;
        f_ido_q       <= ur_plan.ido && (ur_plan.port < PORT_W'(NUM_ROOT_PORTS)) &&
            ido_cpl_en[ur_plan.port[2:0]];
        f_port_q <= ur_plan.port;
        f_closed_q <= ur_closed || epoch_event[ur_plan.port];
        f_split_q <= (ur_plan.port < PORT_W'(NUM_ROOT_PORTS)) ? mps[ur_plan.port[2:0]] : MPS_128;
      end else begin
        f_requester_q <= slot_requester_q[slot];
        f_tag_q       <= slot_tag_q[slot];
        f_ro_q        <= slot_ro_q[slot];
        f_ido_q       <= slot_ido_q[slot];
        f_port_q      <= slot_input_q[slot];
        f_closed_q    <= epoch_event[slot_input_q[slot]];
        f_split_q     <= slot_split_q[slot];
      end
      f_addr_q     <= slot_addr_q[slot];
      f_first_be_q <= slot_first_be_q[slot];
      f_last_be_q  <= slot_last_be_q[slot];
      f_dwords_q   <= slot_dwords_q[slot];
      f_rcb_q      <= slot_rcb_q[slot];
      f_stale_q    <= stale_q[slot];
      f_err_q      <= err_q[slot];
      f_err_beat_q <= err_beat_q[slot];
      f_decerr_q   <= err_decerr_q[slot];
      f_base_q     <= slot_base_q[slot];
      f_first_q    <= em_fresh_q[sel_port];
      f_cur_q      <= em_fresh_q[sel_port] ? {1'b0, slot_addr_q[slot]} : em_cur_q[sel_port];
    end else if (f_port_q < PORT_W'(NUM_PORTS) && epoch_event[f_port_q]) begin
      f_closed_q <= 1'b1;
    end
  end

  // First cut stage. A remainder that fits the payload size goes whole,
  // otherwise the first completion ends at the last completion boundary within
  // one payload size of its first dword, and every later one is a whole
  // payload size long.
  always_ff @(posedge clk) begin
    if (em_state_q == EM_CUT) begin
      logic [1:0] first_skip;
      logic [1:0] last_skip;
      logic [BYTES_W-1:0] end_byte;
      logic [BYTES_W:0] reach;
      logic [BYTES_W-1:0] boundary;
      first_skip = low_skip(f_first_be_q);
      last_skip  = high_skip((f_dwords_q == (LEN_W + 1)'(1)) ? f_first_be_q : f_last_be_q);
      end_byte   = {1'b0, f_addr_q} + {f_dwords_q, 2'b00};
      unique case (f_split_q)
        MPS_512: reach = {1'b0, f_cur_q} + (BYTES_W + 1)'(512);
        MPS_256: reach = {1'b0, f_cur_q} + (BYTES_W + 1)'(256);
        default: reach = {1'b0, f_cur_q} + (BYTES_W + 1)'(128);
      endcase
      boundary = reach[BYTES_W-1:0];
      if (f_first_q) boundary[6:0] = f_rcb_q ? 7'd0 : {reach[6], 6'd0};
      c_end_q        <= end_byte;
      c_total_q      <= {f_dwords_q, 2'b00} - BYTES_W'(first_skip) - BYTES_W'(last_skip);
      c_first_byte_q <= {1'b0, f_addr_q} + BYTES_W'(first_skip);
      c_cpl_end_q    <= (reach < {1'b0, end_byte}) ? boundary : end_byte;
      c_first_skip_q <= first_skip;
    end
  end

  // second cut stage, the completion and its beats
  always_comb begin
    logic [BEATS_W-1:0] beat_start;
    logic [BEATS_W-1:0] chunks;
    logic err_here;
    beat_start = BEATS_W'((f_cur_q >> 4) - BYTES_W'(f_addr_q[11:4]));
    chunks = BEATS_W'(((c_cpl_end_q - 1'b1) >> 4) - (f_cur_q >> 4)) + 1'b1;
    err_here = f_err_q && f_err_beat_q < beat_start + chunks;
    em_final = f_stale_q || f_ur_q || err_here || c_cpl_end_q == c_end_q;

    cpl_desc = '0;
    cpl_desc.requester_id = f_requester_q;
    cpl_desc.tag = f_tag_q;
    cpl_desc.ro = f_ro_q;
    cpl_desc.ido = f_ido_q;
    cpl_desc.port = f_port_q;
    cpl_desc.split = f_split_q;
    cpl_desc.stale = f_closed_q || (f_port_q < PORT_W'(NUM_PORTS) && epoch_event[f_port_q]);
    cpl_desc.lower_addr = f_first_q ? {f_addr_q[6:2], c_first_skip_q} : f_cur_q[6:0];
    cpl_desc.byte_count = BYTE_COUNT_W'(f_first_q ? c_total_q :
                                        c_total_q - (f_cur_q - c_first_byte_q));
    cpl_desc.lane = f_cur_q[3:2];
    if (f_ur_q) begin
      cpl_desc.status     = CPL_UR;
      cpl_desc.byte_count = BYTE_COUNT_W'(4);
      cpl_desc.lower_addr = '0;
    end else if (err_here) begin
      cpl_desc.status = f_decerr_q ? CPL_UR : CPL_CA;
    end else begin
      cpl_desc.status = CPL_SC;
      cpl_desc.dwords = 8'((c_cpl_end_q - f_cur_q) >> 2);
      cpl_desc.chunks = 6'(chunks);
    end

    cpl_job = '0;
    cpl_job.slot = f_slot_q;
    cpl_job.final_job = em_final && !f_ur_q;
    cpl_job.word = f_base_q + DMABUF_ADDR_W'(beat_start >> 1);
    cpl_job.half = beat_start[0];
    cpl_job.beats = (f_stale_q || f_ur_q || err_here) ? '0 : 6'(chunks);
    cpl_has_desc = !f_stale_q;
  end

  assign cpl_valid = em_state_q == EM_PUSH;
  assign em_push = cpl_valid && cpl_ready;
  assign ur_pop = em_push && f_ur_q;

  // emission cursor of each input
  assign em_head_load = em_push && !f_ur_q && em_final;
  assign em_next_slot = slot_next_q[f_slot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      em_count_q <= '0;
      em_fresh_q <= '1;
      em_slot_q  <= '0;
      em_beat_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic finishing;
        logic empty_after;
        finishing   = em_head_load && sel_q == REQ_W'(port);
        empty_after = em_count_q[port] == '0 || (em_count_q[port] == COUNT_W'(1) && finishing);
        em_count_q[port] <= em_count_q[port] + COUNT_W'(alloc && alloc_input == PORT_W'(port)) -
            COUNT_W'(finishing);
        if (alloc && alloc_input == PORT_W'(port) && empty_after) begin
          em_slot_q[port]  <= alloc_slot_q;
          em_fresh_q[port] <= 1'b1;
          em_beat_q[port]  <= '0;
        end else if (finishing) begin
          em_slot_q[port]  <= em_next_slot;
          em_fresh_q[port] <= 1'b1;
          em_beat_q[port]  <= '0;
        end else if (em_push && sel_q == REQ_W'(port)) begin
          em_fresh_q[port] <= 1'b0;
          em_cur_q[port]   <= c_cpl_end_q;
          em_beat_q[port]  <= BEATS_W'((c_cpl_end_q >> 4) - BYTES_W'(f_addr_q[11:4]));
        end
      end
    end
  end

endmodule
