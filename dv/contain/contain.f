rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/common/wk_err_if.sv
rtl/common/wk_discard_if.sv
rtl/common/wk_replay_drop_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_contain_stat_if.sv
rtl/common/wk_upset_if.sv
rtl/prim/wk_tmr_reg.sv
-f rtl/contain.f
dv/chk/wk_contain_chk.sv
dv/contain/wk_contain_model_pkg.sv
+incdir+dv/chk
+incdir+dv/contain
dv/contain/wk_contain_tb.sv
