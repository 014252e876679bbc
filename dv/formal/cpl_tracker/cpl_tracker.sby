[options]
mode bmc
depth 16
timeout 400

[engines]
smtbmc yices

[script]
read_slang -D FORMAL wk_pkg.sv wk_tmr_reg.sv wk_cpl_tracker_pkg.sv wk_tag_if.sv wk_depart_if.sv wk_blk_cfg_if.sv wk_contain_if.sv wk_err_if.sv wk_upset_if.sv wk_cpl_tracker_match.sv wk_cpl_tracker_store.sv wk_cpl_tracker_sweep.sv wk_cpl_tracker_time.sv wk_cpl_tracker.sv wk_cpl_tracker_fv.sv --top wk_cpl_tracker_fv
cutpoint w:u_dut.now w:u_dut.tick w:u_dut.u_store.stamp
setundef -undriven -anyseq
prep -top wk_cpl_tracker_fv
memory_map

[files]
rtl/common/wk_pkg.sv
rtl/prim/wk_tmr_reg.sv
rtl/host/wk_cpl_tracker_pkg.sv
rtl/common/wk_tag_if.sv
rtl/common/wk_depart_if.sv
rtl/common/wk_blk_cfg_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_upset_if.sv
rtl/host/wk_cpl_tracker_match.sv
rtl/host/wk_cpl_tracker_store.sv
rtl/host/wk_cpl_tracker_sweep.sv
rtl/host/wk_cpl_tracker_time.sv
rtl/host/wk_cpl_tracker.sv
dv/formal/cpl_tracker/wk_cpl_tracker_fv.sv
