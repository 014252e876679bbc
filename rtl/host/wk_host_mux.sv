module wk_host_mux
  import wk_pkg::*;
  import wk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // cpu writes and reads
    input  logic         wr_valid,
    output logic         wr_ready,
    input  wk_host_req_t wr,
    output logic         wr_entered,
    input  logic         rd_valid,
    output logic         rd_ready,
    input  wk_host_req_t rd,

    // inbound read completions
    input  logic                        cpl_valid,
    output logic                        cpl_ready,
    input  logic         [  BEAT_W-1:0] cpl_data,
    input  logic                        cpl_sop,
    input  logic                        cpl_eop,
    input  logic         [NBYTES_W-1:0] cpl_nbytes,
    input  wk_tlp_meta_t                cpl_meta,
    input  logic                        cpl_closed,

    // msi writes
    input  logic                        msi_valid,
    output logic                        msi_ready,
    input  logic         [  BEAT_W-1:0] msi_data,
    input  logic                        msi_sop,
    input  logic                        msi_eop,
    input  logic         [NBYTES_W-1:0] msi_nbytes,
    input  wk_tlp_meta_t                msi_meta,

    // credits of the host input
    input logic                          ret_valid,
    input wk_class_e                     ret_cls,
    input logic      [ HDR_CREDIT_W-1:0] ret_hdr,
    input logic      [DATA_CREDIT_W-1:0] ret_data,

    // tags of non-posted cpu requests
    output logic                    alloc_valid,
    input  logic                    alloc_ready,
    input  logic [       TAG_W-1:0] alloc_tag,
    output logic                    alloc_config,
    output logic                    alloc_write,
    output logic [      PORT_W-1:0] alloc_port,
    output logic [BYTE_COUNT_W-1:0] alloc_byte_count,
    output logic [             6:0] alloc_lower_addr,
    output logic [             7:0] alloc_ctx,
    input  logic                    end_valid,
    input  logic [       TAG_W-1:0] end_tag,
    output logic                    enter_valid,
    output logic [ TAG_INDEX_W-1:0] enter_index,
    output logic                    drop_valid,
    output logic [       TAG_W-1:0] drop_tag,

    // root ports closed by containment or a port reset, and the cycle each input closes
    input logic [NUM_ROOT_PORTS-1:0] blocked,
    input logic [     NUM_PORTS-1:0] epoch_event,

    // a completion whose input closed and reopened before it entered was dropped
    output logic stale_out,

    // a request was dropped because its tag ended before it entered
    output logic ended_out,

    // host input
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic         [  BEAT_W-1:0] out_data,
    output logic                        out_sop,
    output logic                        out_eop,
    output logic         [NBYTES_W-1:0] out_nbytes,
    output wk_tlp_meta_t                out_meta
);

  typedef enum logic [1:0] {
    SRC_WR,
    SRC_RD,
    SRC_CPL,
    SRC_MSI
  } src_e;

  localparam int NUM_SRC = 4;

  logic         [      NUM_SRC-1:0]                    src_valid;
  logic         [      NUM_SRC-1:0][       BEAT_W-1:0] src_data;
  logic         [      NUM_SRC-1:0]                    src_sop;
  logic         [      NUM_SRC-1:0]                    src_eop;
  logic         [      NUM_SRC-1:0][     NBYTES_W-1:0] src_nbytes;
  wk_tlp_meta_t [      NUM_SRC-1:0]                    src_meta;
  logic         [      NUM_SRC-1:0]                    src_tag;
  logic         [      NUM_SRC-1:0]                    eligible;
  logic         [      NUM_SRC-1:0][DATA_CREDIT_W-1:0] need_data;

  logic         [  NUM_CLASSES-1:0][   HDR_CREDIT_W:0] hdr_avail_q;
  logic         [  NUM_CLASSES-1:0][  DATA_CREDIT_W:0] data_avail_q;

  logic                                                locked_q;
  src_e                                                lock_src_q;
  logic                                                prefer_rd_q;
  logic         [              1:0]                    turn_q;
  logic                                                out_valid_q;
  src_e                                                out_src_q;
  logic                                                out_tagged_q;
  logic         [        TAG_W-1:0]                    out_tag_q;
  logic         [DATA_CREDIT_W-1:0]                    out_need_q;
  logic                                                sop_sent_q;
  logic                                                closed_q;
  logic                                                sink_q;

  logic                                                transfer;
  logic                                                can_load;
  logic                                                start;
  src_e                                                pick;
  src_e                                                load_src;
  logic                                                load;
  logic                                                kill;
  logic                                                tag_kill;
  logic                                                cpl_kill;
  logic                                                port_blocked;
  logic                                                reopened;

  // sources
  assign src_valid  = {msi_valid, cpl_valid, rd_valid, wr_valid};
  assign src_data   = {msi_data, cpl_data, rd.data, wr.data};
  assign src_sop    = {msi_sop, cpl_sop, rd.sop, wr.sop};
  assign src_eop    = {msi_eop, cpl_eop, rd.eop, wr.eop};
  assign src_nbytes = {msi_nbytes, cpl_nbytes, rd.nbytes, wr.nbytes};
  assign src_meta   = {msi_meta, cpl_meta, rd.meta, wr.meta};
  assign src_tag    = {1'b0, 1'b0, rd.need_tag, wr.need_tag};

  // A tlp starts only when its class has the credits. A request also needs a
  // free tag and an empty output register, so that taking the tag never
  // waits on the host input's ready.
  always_comb begin
    for (int source = 0; source < NUM_SRC; source++) begin
      need_data[source] = tlp_fmt(src_data[source]) [1] ?
          data_credits(tlp_length(src_data[source])) : '0;
      eligible[source] = src_valid[source] && src_sop[source] &&
          hdr_avail_q[src_meta[source].cls] != '0 &&
          data_avail_q[src_meta[source].cls] >= (DATA_CREDIT_W + 1)'(need_data[source]) &&
          (!src_tag[source] || (alloc_ready && !out_valid_q));
    end
  end

  // round robin over cpu requests, completions and msi writes, per tlp
  always_comb begin
    logic cpu;
    src_e cpu_src;
    cpu     = eligible[SRC_WR] || eligible[SRC_RD];
    cpu_src = (eligible[SRC_RD] && (prefer_rd_q || !eligible[SRC_WR])) ? SRC_RD : SRC_WR;
    pick    = cpu_src;
    start   = 1'b0;
    for (int step = 0; step < 3; step++) begin
      logic [2:0] order;
      order = 3'(turn_q) + 3'(step);
      if (order >= 3'd3) order = order - 3'd3;
      if (!start) begin
        unique case (order[1:0])
          2'd0:
          if (cpu) begin
            pick  = cpu_src;
            start = 1'b1;
          end
          2'd1:
          if (eligible[SRC_CPL]) begin
            pick  = SRC_CPL;
            start = 1'b1;
          end
          default:
          if (eligible[SRC_MSI]) begin
            pick  = SRC_MSI;
            start = 1'b1;
          end
        endcase
      end
    end
  end

  // Output register. A request is dropped here when its tag ends or its port
  // is blocked while it waits. The tracker releases the tags queued toward a
  // port once that port's flush is over, which holds only if nothing enters
  // input 8 toward a blocked port. A request dropped for its port is reported
  // on drop_valid so that the tracker ends its tag, because the tag may have
  // been taken after containment ended the tags of that port.
  assign port_blocked = out_tagged_q && blocked[out_meta.dest[2:0]];
  assign out_valid = rst_n && out_valid_q && !(out_sop && sop_sent_q) && !port_blocked && !reopened;
  assign transfer = out_valid && out_ready;
  assign tag_kill = out_valid_q && out_tagged_q && !transfer &&
      ((end_valid && end_tag == out_tag_q) || port_blocked);

  // A completion that saw its input close still enters while the port is
  // blocked, where input 8 discards it. Once the port has reopened it must
  // not reach the new link partner, so it is dropped here with its beats.
  assign reopened = out_src_q == SRC_CPL && out_sop &&
      (closed_q || (out_meta.dest < PORT_W'(NUM_PORTS) && epoch_event[out_meta.dest])) &&
      !(out_meta.dest < PORT_W'(NUM_ROOT_PORTS) && blocked[out_meta.dest[2:0]]);
  assign cpl_kill = out_valid_q && reopened;
  assign kill = tag_kill || cpl_kill;
  assign stale_out = cpl_kill;
  assign ended_out = tag_kill && end_valid && end_tag == out_tag_q;

  assign enter_valid = transfer && out_sop && out_tagged_q;
  assign enter_index = out_tag_q[TAG_INDEX_W-1:0];
  assign drop_valid = out_valid_q && port_blocked;
  assign drop_tag = out_tag_q;
  assign can_load = rst_n && (!out_valid_q || transfer);
  assign load_src = locked_q ? lock_src_q : pick;
  assign load = can_load && !sink_q && (locked_q ? src_valid[lock_src_q] : start);

  assign wr_ready = load && load_src == SRC_WR;
  assign rd_ready = load && load_src == SRC_RD;
  assign cpl_ready = (load && load_src == SRC_CPL) || sink_q;
  assign msi_ready = load && load_src == SRC_MSI;

  assign alloc_valid = load && !locked_q && src_tag[pick];
  assign alloc_config = (pick == SRC_RD) ? rd.cfg : wr.cfg;
  assign alloc_write = (pick == SRC_RD) ? rd.write : wr.write;
  assign alloc_port = src_meta[pick].dest;
  assign alloc_byte_count = (pick == SRC_RD) ? rd.byte_count : wr.byte_count;
  assign alloc_lower_addr = (pick == SRC_RD) ? rd.lower_addr : wr.lower_addr;
  assign alloc_ctx = (pick == SRC_RD) ? rd.ctx : wr.ctx;

  assign wr_entered = (transfer && out_eop && out_src_q == SRC_WR) || (kill && out_src_q == SRC_WR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      locked_q     <= 1'b0;
      prefer_rd_q  <= 1'b0;
      turn_q       <= '0;
      sop_sent_q   <= 1'b0;
      out_tagged_q <= 1'b0;
      closed_q     <= 1'b0;
      sink_q       <= 1'b0;
    end else begin
      sop_sent_q <= transfer && out_sop;
      if (load) begin
        closed_q <= load_src == SRC_CPL &&
            (cpl_closed || (cpl_meta.dest < PORT_W'(NUM_PORTS) && epoch_event[cpl_meta.dest]));
      end else if (out_meta.dest < PORT_W'(NUM_PORTS) && epoch_event[out_meta.dest]) begin
        closed_q <= 1'b1;
      end
      if (cpl_kill && !out_eop) sink_q <= 1'b1;
      else if (sink_q && cpl_valid && cpl_eop) sink_q <= 1'b0;
      if (sink_q && cpl_valid && cpl_eop) locked_q <= 1'b0;
      if (load) begin
        out_valid_q  <= 1'b1;
        out_tagged_q <= !locked_q && src_tag[pick];
        locked_q     <= !src_eop[load_src];
        if (!locked_q) begin
          lock_src_q <= pick;
          unique case (pick)
            SRC_CPL: turn_q <= 2'd2;
            SRC_MSI: turn_q <= 2'd0;
            default: begin
              turn_q      <= 2'd1;
              prefer_rd_q <= pick == SRC_WR;
            end
          endcase
        end
      end else if (transfer || kill) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data   <= src_data[load_src];
      out_sop    <= src_sop[load_src];
      out_eop    <= src_eop[load_src];
      out_nbytes <= src_nbytes[load_src];
      out_meta   <= src_meta[load_src];
      out_src_q  <= load_src;
      if (!locked_q) out_need_q <= need_data[pick];
      if (!locked_q && src_tag[pick]) begin
        out_data[55:48] <= alloc_tag;
        out_tag_q       <= alloc_tag;
      end
    end
  end

  // Input 8 gets the credits a root port advertises, which its store pools are
  // sized for. They are taken when a tlp starts and come back from the store,
  // or at once for a request dropped in the output register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_avail_q[CLS_P]    <= (HDR_CREDIT_W + 1)'(ADV_PH);
      hdr_avail_q[CLS_NP]   <= (HDR_CREDIT_W + 1)'(ADV_NPH);
      hdr_avail_q[CLS_CPL]  <= (HDR_CREDIT_W + 1)'(ADV_CPLH);
      data_avail_q[CLS_P]   <= (DATA_CREDIT_W + 1)'(ADV_PD);
      data_avail_q[CLS_NP]  <= (DATA_CREDIT_W + 1)'(ADV_NPD);
      data_avail_q[CLS_CPL] <= (DATA_CREDIT_W + 1)'(ADV_CPLD);
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_avail_q[cls] <= hdr_avail_q[cls]
            - (HDR_CREDIT_W + 1)'(load && !locked_q && src_meta[pick].cls == wk_class_e'(cls))
            + ((ret_valid && ret_cls == wk_class_e'(cls)) ? (HDR_CREDIT_W + 1)'(ret_hdr) : '0)
            + (HDR_CREDIT_W + 1)'(kill && out_meta.cls == wk_class_e'(cls));
        data_avail_q[cls] <= data_avail_q[cls]
            - ((load && !locked_q && src_meta[pick].cls == wk_class_e'(cls)) ?
               (DATA_CREDIT_W + 1)'(need_data[pick]) : '0)
            + ((ret_valid && ret_cls == wk_class_e'(cls)) ? (DATA_CREDIT_W + 1)'(ret_data) : '0)
            + ((kill && out_meta.cls == wk_class_e'(cls)) ? (DATA_CREDIT_W + 1)'(out_need_q) : '0);
      end
    end
  end

endmodule
