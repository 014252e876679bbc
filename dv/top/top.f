+incdir+dv/chk
+incdir+dv/model
+incdir+dv/top
-f rtl/prim_sim_macros.f
-f rtl/wk_rc.f
dv/chk/wk_cfg_chk.sv
dv/chk/wk_contain_chk.sv
dv/chk/wk_contain_cover.sv
dv/chk/wk_cpl_tracker_chk.sv
dv/chk/wk_cpl_tracker_cover.sv
dv/chk/wk_dll_chk.sv
dv/chk/wk_ecc_ram_chk.sv
dv/chk/wk_fifo_chk.sv
dv/chk/wk_host_bridge_chk.sv
dv/chk/wk_host_bridge_chk_dma.sv
dv/chk/wk_host_bridge_chk_np.sv
dv/chk/wk_host_bridge_chk_rd.sv
dv/chk/wk_lcrc_beat_chk.sv
dv/chk/wk_lfsr_chk.sv
dv/chk/wk_peer_table_chk.sv
dv/chk/wk_ram_1rw_chk.sv
dv/chk/wk_reasm_chk.sv
dv/chk/wk_sched_chk.sv
dv/chk/wk_sched_cover.sv
dv/chk/wk_scrub_chk.sv
dv/chk/wk_tl_egress_chk.sv
dv/chk/wk_tl_egress_field_chk.sv
dv/chk/wk_tl_ingress_chk.sv
dv/chk/wk_tmr_reg_chk.sv
dv/chk/wk_voq_chk.sv
dv/chk/wk_voq_split_chk.sv
dv/model/wk_tb_pkg.sv
dv/top/wk_scrub_mon_pkg.sv
dv/model/wk_ref_cfg_pkg.sv
dv/model/wk_ref_pkg.sv
dv/bfm/wk_lp_pkg.sv
dv/bfm/wk_axi_pkg.sv
dv/model/wk_ref_model_pkg.sv
dv/top/wk_rc_util_pkg.sv
dv/top/wk_rc_corner_pkg.sv
dv/top/wk_rc_host_stress_pkg.sv
dv/top/wk_rc_host_case_pkg.sv
dv/top/wk_rc_reset_pkg.sv
dv/top/wk_rc_link_case_pkg.sv
dv/top/wk_rc_split_case_pkg.sv
dv/top/wk_rc_stress_pkg.sv
dv/top/wk_rc_split_cpl_case_pkg.sv
dv/top/wk_rc_hold_case_pkg.sv
dv/top/wk_rc_test_pkg.sv
dv/top/wk_rc_link_util_pkg.sv
dv/prim/wk_ram_1rw_upset.sv
dv/top/wk_ram_upset_site.sv
dv/top/wk_tmr_upset_site.sv
dv/top/wk_scrub_visit_mon.sv
dv/bfm/wk_lp_phy.sv
dv/bfm/wk_lp_dll.sv
dv/bfm/wk_lp_endpoint.sv
dv/bfm/wk_axi_mem_model.sv
dv/bfm/wk_cpu_model.sv
dv/model/wk_ref_model.sv
dv/top/wk_rc_tb.sv
