rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/prim/wk_prim_pkg.sv
rtl/switch/wk_voq_pkg.sv
rtl/host/wk_host_pkg.sv
rtl/host/wk_cpl_tracker_pkg.sv
rtl/dll/wk_dll_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/common/wk_cell_if.sv
rtl/common/wk_sched_if.sv
rtl/common/wk_credit_if.sv
rtl/common/wk_credit_ret_if.sv
rtl/common/wk_fc_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_upset_if.sv
rtl/common/wk_scrub_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_blk_cfg_if.sv
rtl/common/wk_mmio_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_xbar_cfg_if.sv
rtl/common/wk_scrub_stat_if.sv
rtl/common/wk_order_if.sv
rtl/common/wk_tag_if.sv
rtl/common/wk_depart_if.sv
rtl/common/wk_discard_if.sv
rtl/common/wk_replay_drop_if.sv
rtl/common/wk_contain_stat_if.sv
rtl/common/wk_blk_stat_if.sv
rtl/switch/wk_reasm_ledger_if.sv
rtl/prim/wk_ram_macro.sv
rtl/prim/wk_ram_1rw.sv
rtl/prim/wk_secded_enc.sv
rtl/prim/wk_secded_dec.sv
rtl/prim/wk_ecc_ram.sv
rtl/prim/wk_tmr_reg.sv
rtl/prim/wk_lfsr.sv
rtl/prim/wk_lcrc_beat.sv
rtl/prim/wk_crc16_dllp.sv
rtl/prim/wk_fifo.sv
rtl/dll/wk_dll_fc.sv
rtl/dll/wk_dll_frame.sv
rtl/dll/wk_dll_replay.sv
rtl/dll/wk_dll_rx.sv
rtl/dll/wk_dll_tx.sv
rtl/dll/wk_dll.sv
rtl/tl/wk_tl_ingress_route.sv
rtl/tl/wk_tl_ingress_credit.sv
rtl/tl/wk_tl_ingress.sv
rtl/tl/wk_tl_egress_claim.sv
rtl/tl/wk_tl_egress_field.sv
rtl/tl/wk_tl_egress_rsv.sv
rtl/tl/wk_tl_egress_mps.sv
rtl/tl/wk_tl_egress.sv
rtl/tl/wk_peer_table.sv
rtl/tl/wk_root_port.sv
rtl/switch/wk_order.sv
rtl/switch/wk_voq_flush.sv
rtl/switch/wk_voq_free.sv
rtl/switch/wk_voq_head.sv
rtl/switch/wk_voq_send.sv
rtl/switch/wk_voq_tail.sv
rtl/switch/wk_voq_split.sv
rtl/switch/wk_voq_write.sv
rtl/switch/wk_voq.sv
rtl/switch/wk_sched_fill.sv
rtl/switch/wk_sched_grant.sv
rtl/switch/wk_sched_iter.sv
rtl/switch/wk_sched_merge.sv
rtl/switch/wk_sched_perm.sv
rtl/switch/wk_sched_sum.sv
rtl/switch/wk_sched.sv
rtl/switch/wk_xbar.sv
rtl/switch/wk_reasm_arrive.sv
rtl/switch/wk_reasm_list.sv
rtl/switch/wk_reasm_scan.sv
rtl/switch/wk_reasm_quota.sv
rtl/switch/wk_reasm_read.sv
rtl/switch/wk_reasm.sv
rtl/host/wk_host_bridge.sv
rtl/host/wk_host_cpl.sv
rtl/host/wk_host_mark_fifo.sv
rtl/host/wk_host_dmard.sv
rtl/host/wk_host_cplgen.sv
rtl/host/wk_host_decode.sv
rtl/host/wk_host_mgr.sv
rtl/host/wk_host_mmio.sv
rtl/host/wk_host_mux.sv
rtl/host/wk_host_rdbuf.sv
rtl/host/wk_host_rdctl.sv
rtl/host/wk_host_sub_rd.sv
rtl/host/wk_host_sub_wr.sv
rtl/host/wk_cpl_tracker_match.sv
rtl/host/wk_cpl_tracker_store.sv
rtl/host/wk_cpl_tracker_sweep.sv
rtl/host/wk_cpl_tracker_time.sv
rtl/host/wk_cpl_tracker.sv
rtl/cfg/wk_cfg.sv
rtl/cfg/wk_cfg_blk.sv
rtl/cfg/wk_cfg_msi.sv
rtl/cfg/wk_cfg_port.sv
rtl/cfg/wk_reg_counter.sv
rtl/contain/wk_contain.sv
rtl/contain/wk_contain_count.sv
rtl/contain/wk_contain_err.sv
rtl/contain/wk_contain_seq.sv
rtl/scrub/wk_scrub.sv
rtl/top/wk_contain_view.sv
rtl/top/wk_err_merge.sv
rtl/top/wk_rc.sv
