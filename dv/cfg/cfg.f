rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/common/wk_mmio_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_blk_cfg_if.sv
rtl/common/wk_contain_stat_if.sv
rtl/common/wk_scrub_stat_if.sv
rtl/common/wk_blk_stat_if.sv
-f rtl/cfg.f
dv/chk/wk_cfg_chk.sv
dv/cfg/wk_cfg_model_pkg.sv
+incdir+dv/chk
+incdir+dv/cfg
dv/cfg/wk_cfg_tb.sv
