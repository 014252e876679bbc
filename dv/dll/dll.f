-f rtl/prim_sim_macros.f
rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
-f rtl/prim.f
rtl/common/wk_tlp_if.sv
rtl/common/wk_fc_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_upset_if.sv
rtl/common/wk_scrub_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_discard_if.sv
rtl/common/wk_replay_drop_if.sv
-f rtl/dll.f
dv/model/wk_tb_pkg.sv
dv/bfm/wk_lp_pkg.sv
dv/bfm/wk_lp_phy.sv
dv/bfm/wk_lp_dll.sv
dv/prim/wk_ram_1rw_upset.sv
dv/chk/wk_dll_chk.sv
+incdir+dv/chk
+incdir+dv/dll
dv/dll/wk_dll_tb.sv
