dv/sched/sched.vlt
rtl/common/wk_pkg.sv
rtl/common/wk_sched_if.sv
rtl/common/wk_credit_if.sv
rtl/common/wk_xbar_cfg_if.sv
rtl/prim/wk_prim_pkg.sv
rtl/prim/wk_lfsr.sv
rtl/switch/wk_sched_sum.sv
rtl/switch/wk_sched_perm.sv
rtl/switch/wk_sched_iter.sv
rtl/switch/wk_sched_merge.sv
rtl/switch/wk_sched_fill.sv
rtl/switch/wk_sched_grant.sv
rtl/switch/wk_sched.sv
dv/chk/wk_sched_chk.sv
dv/sched/wk_sched_ref_pkg.sv
+incdir+dv/chk
dv/sched/wk_sched_tb.sv
