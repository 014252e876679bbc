-f rtl/prim.f
-f rtl/prim_sim_macros.f
rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/switch/wk_voq_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/common/wk_cell_if.sv
rtl/common/wk_depart_if.sv
rtl/common/wk_sched_if.sv
rtl/common/wk_credit_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_scrub_if.sv
rtl/common/wk_blk_cfg_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_discard_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_credit_ret_if.sv
rtl/common/wk_order_if.sv
rtl/switch/wk_order.sv
rtl/switch/wk_voq_free.sv
rtl/switch/wk_voq_split.sv
rtl/switch/wk_voq_write.sv
rtl/switch/wk_voq_tail.sv
rtl/switch/wk_voq_head.sv
rtl/switch/wk_voq_send.sv
rtl/switch/wk_voq_flush.sv
rtl/switch/wk_voq.sv
dv/chk/wk_voq_chk.sv
dv/prim/wk_ram_1rw_upset.sv
dv/chk/wk_voq_split_chk.sv
dv/voq/wk_voq_model_pkg.sv
dv/voq/wk_voq_harness.sv
+incdir+dv/chk
dv/voq/wk_voq_tb.sv
