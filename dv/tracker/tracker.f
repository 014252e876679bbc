rtl/common/wk_pkg.sv
rtl/common/wk_tag_if.sv
rtl/common/wk_depart_if.sv
rtl/common/wk_blk_cfg_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_upset_if.sv
rtl/prim/wk_tmr_reg.sv
rtl/host/wk_cpl_tracker_pkg.sv
rtl/host/wk_cpl_tracker_time.sv
rtl/host/wk_cpl_tracker_store.sv
rtl/host/wk_cpl_tracker_sweep.sv
rtl/host/wk_cpl_tracker_match.sv
rtl/host/wk_cpl_tracker.sv
dv/chk/wk_cpl_tracker_chk.sv
dv/chk/wk_cpl_tracker_cover.sv
dv/tracker/wk_tracker_model_pkg.sv
+incdir+dv/chk
dv/tracker/wk_tracker_tb.sv
