// unit checkers
  bind wk_cfg wk_cfg_chk u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (mmio.req),
      .ready    (mmio.ready),
      .rsp_valid(mmio.rsp_valid),
      .rsp_err  (mmio.rsp_err),
      .msi_valid(msi.valid),
      .msi_ready(msi.ready),
      .msi_data (msi.data),
      .msi_sop  (msi.sop),
      .msi_eop  (msi.eop),
      .msi_req  (contain.msi_req),
      .msi_done (contain.msi_done),
      .irq      (irq)
  );

  bind wk_contain wk_contain_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .contained  (contain.contained),
      .blocked    (contain.blocked),
      .flush_valid(contain.flush_valid),
      .flush_port (contain.flush_port),
      .flush_done (contain.flush_done),
      .reasm_valid(contain.reasm_valid),
      .reasm_port (contain.reasm_port),
      .reasm_done (contain.reasm_done),
      .tags_valid (contain.tags_valid),
      .tags_port  (contain.tags_port),
      .tags_done  (contain.tags_done),
      .msi_req    (stat.msi_req),
      .msi_port   (stat.msi_port),
      .msi_done   (stat.msi_done),
      .seq_active (stat.seq_active),
      .flushing   (flushing)
  );

  bind wk_dll wk_dll_chk u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx_data      (tx_data),
      .tx_sop       (tx_sop),
      .tx_eop       (tx_eop),
      .tx_type      (tx_type),
      .tx_nbytes    (tx_nbytes),
      .tx_nullify   (tx_nullify),
      .link_reset   (link_reset),
      .rx_tlp_valid (rx_tlp.valid),
      .rx_tlp_sop   (rx_tlp.sop),
      .rx_tlp_eop   (rx_tlp.eop),
      .rx_tlp_good  (rx_tlp.good),
      .tx_tlp_valid (tx_tlp.valid),
      .tx_tlp_ready (tx_tlp.ready),
      .tx_tlp_sop   (tx_tlp.sop),
      .tx_tlp_eop   (tx_tlp.eop),
      .used         (u_replay.used),
      .unacked      (u_replay.unacked),
      .replay_active(u_replay.replay_active_q),
      .commit_valid (commit_valid),
      .frame_start  (u_frame.take && tx_tlp.sop),
      .halted       (halted),
      .init_done    (init_done),
      .read_issue   (u_replay.issue),
      .read_addr    (u_replay.rd_addr_q),
      .free_ptr     (u_replay.free_ptr_q),
      .alloc_ptr    (u_replay.alloc_ptr_q)
  );

  bind wk_host_bridge wk_host_bridge_chk u_chk (.*);

  bind wk_tl_ingress wk_tl_ingress_chk #(
      .PORT(PORT)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(rx.valid),
      .rx_sop(rx.sop),
      .rx_eop(rx.eop),
      .rx_nbytes(rx.nbytes),
      .out_valid(tlp_out.valid),
      .out_sop(tlp_out.sop),
      .out_eop(tlp_out.eop),
      .out_nbytes(tlp_out.nbytes),
      .out_good(tlp_out.good),
      .out_meta(tlp_out.meta),
      .port_off(port_off),
      .events(err.event_pulse),
      .hdr_valid(err.hdr_valid),
      .init_done(fc.init_done),
      .adv_update(fc.adv_update),
      .room_hdr(u_credit.room_hdr_q),
      .room_data(u_credit.room_data_q)
  );

  bind wk_ram_1rw wk_ram_1rw_chk #(
      .WORDS(WORDS),
      .WIDTH(WIDTH),
      .HOLD_RDATA(HOLD_RDATA)
  ) u_chk (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .rdata(rdata)
  );

  bind wk_ecc_ram wk_ecc_ram_chk #(
      .WORDS(WORDS)
  ) u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .we         (we),
      .addr       (addr),
      .rvalid     (rvalid),
      .rd_sbe     (rd_sbe),
      .rd_dbe     (rd_dbe),
      .init_done  (init_done),
      .scrub_req  (scrub_req),
      .scrub_ack  (scrub_ack),
      .scrub_addr (scrub_addr),
      .scrub_sbe  (scrub_sbe),
      .scrub_dbe  (scrub_dbe),
      .scrub_read (scrub_read),
      .scrub_write(scrub_write),
      .ram_addr   (ram_addr)
  );

  bind wk_tmr_reg wk_tmr_reg_chk #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (d),
      .q       (q),
      .disagree(disagree),
      .copy_a  (copy_a),
      .copy_b  (copy_b),
      .copy_c  (copy_c)
  );

  bind wk_lfsr wk_lfsr_chk #(
      .WIDTH(WIDTH),
      .SEED (SEED)
  ) u_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .state(state)
  );

  bind wk_lcrc_beat wk_lcrc_beat_chk u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (valid),
      .nbytes   (nbytes),
      .crc      (crc),
      .crc_valid(crc_valid)
  );

  bind wk_fifo wk_fifo_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  bind wk_sched wk_sched_chk u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .weight      (weight),
      .random_match(random_match),
      .merged_match(merged_match),
      .slot_match  (slot_match),
      .grant_match (grant_match),
      .grant_valid (grant_valid),
      .grant_out   (grant_out),
      .sel_valid   (sel_valid),
      .sel_src     (sel_src),
      .rsv_valid   (rsv_valid),
      .rsv_src     (rsv_src)
  );

  bind wk_scrub wk_scrub_chk #(
      .NUM_RAMS(NUM_RAMS)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .scrub_enable(blk.scrub_enable),
      .req         (req_q),
      .ack         (ack)
  );

  bind wk_reasm wk_reasm_chk #(
      .OUTPUT(OUTPUT)
  ) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase_q),
      .cell_valid    (cell_in.cell_valid[0]),
      .cell_src      (cell_in.src_port),
      .sel_valid     (xcfg.sel_valid[OUTPUT]),
      .sel_src       (xcfg.sel_src[OUTPUT]),
      .rsv_valid     (credit.rsv_valid),
      .available     (available_q),
      .free_count    (free_count),
      .out_valid     (tlp_out.valid),
      .out_ready     (tlp_out.ready),
      .out_data      (tlp_out.data),
      .out_sop       (tlp_out.sop),
      .out_eop       (tlp_out.eop),
      .out_nbytes    (tlp_out.nbytes),
      .out_nullify   (tlp_out.nullify),
      .reasm_valid   (contain.reasm_valid),
      .reasm_done    (contain.reasm_done[OUTPUT]),
      .protocol_error(protocol_error),
      .list_collision(list_collision),
      .overflow      (overflow)
  );

  bind wk_tl_egress wk_tl_egress_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_ready   (tlp_in.ready),
      .out_valid  (tlp_out.valid),
      .out_ready  (tlp_out.ready),
      .out_data   (tlp_out.data),
      .out_sop    (tlp_out.sop),
      .out_eop    (tlp_out.eop),
      .out_nbytes (tlp_out.nbytes),
      .out_nullify(tlp_out.nullify),
      .out_split  (tlp_out.meta.split),
      .claim_valid(credit.claim_valid),
      .claim_src  (credit.claim_src),
      .overflow   (rsv_overflow),
      .underflow  (rsv_underflow)
  );

  bind wk_tl_egress_field wk_tl_egress_field_chk #(
      .WIDTH(WIDTH)
  ) u_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_down       (link_down),
      .clear           (clear),
      .infinite        (infinite),
      .limit           (limit_q),
      .consumed        (consumed_q),
      .reserved        (reserved_q),
      .avail           (avail_q),
      .increase_valid  (increase_valid_q),
      .increase        (increase_q)
  );

  bind wk_cpl_tracker wk_cpl_tracker_chk u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (tag.alloc_valid),
      .alloc_ready (tag.alloc_ready),
      .alloc_tag   (tag.alloc_tag),
      .lookup_valid(tag.lookup_valid),
      .lookup_ready(tag.lookup_ready),
      .lookup_tag  (tag.lookup_tag),
      .result_valid(tag.result_valid),
      .result_match(tag.result_match),
      .result_final(tag.result_final),
      .end_valid   (tag.end_valid),
      .end_ready   (tag.end_ready),
      .end_tag     (tag.end_tag),
      .end_timeout (tag.end_timeout),
      .tags_valid  (contain.tags_valid),
      .tags_done   (contain.tags_done),
      .prescale    (blk.prescale),
      .cpl_timeout (blk.cpl_timeout),
      .upset       (upset.disagree)
  );

  bind wk_voq wk_voq_chk #(
      .INPUT(INPUT)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .phase(sched.phase),
      .weight(sched.weight),
      .in_accept(tlp_in.valid && tlp_in.ready),
      .in_ready(tlp_in.ready),
      .in_sop(tlp_in.sop),
      .in_eop(tlp_in.eop),
      .cell_valid(cell_out.cell_valid[0]),
      .beat_valid(cell_out.valid[0]),
      .beat_sop(cell_out.sop[0]),
      .beat_eop(cell_out.eop[0]),
      .reinit(reinit),
      .pool_pop(pool_pop),
      .pool_ok(pool_ok),
      .pool_cell(pool_cell),
      .pool_push(pool_push),
      .pool_push_cell(pool_push_cell),
      .alloc_fail(u_write.alloc_fail),
      .large_alloc(u_write.alloc),
      .unit_take(unit_cell_take),
      .link_pending(u_write.link_req),
      .link_new(u_write.alloc && u_write.past_stage),
      .link_ack(link_ack),
      .fifo_in_valid(fifo_in_valid),
      .fifo_in_ready(fifo_in_ready),
      .grant(grant),
      .flush_take(flush_take),
      .unit_count(unit_count),
      .cells(ord.cells),
      .flushing(flushing),
      .commit_valid(commit.valid),
      .desc_write(desc_write),
      .credit_valid(credit_ret.valid),
      .pack_full(pack_valid && u_tail.finish == 2'd0),
      .sealed_commit (u_tail.busy && !u_tail.commit.long_tlp && completing[u_tail.sq] &&
                      unit_count[u_tail.sq] == 10'd1),
      .flush_move(flush_take && flush_kind == TAKE_MOVE),
      .flush_discard(flush_take && flush_kind == TAKE_DISCARD)
  );
