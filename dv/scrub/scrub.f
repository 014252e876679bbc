rtl/common/wk_pkg.sv
rtl/common/wk_blk_cfg_if.sv
rtl/common/wk_scrub_if.sv
rtl/common/wk_upset_if.sv
rtl/common/wk_scrub_stat_if.sv
rtl/common/wk_err_if.sv
rtl/scrub/wk_scrub.sv
dv/chk/wk_scrub_chk.sv
dv/scrub/wk_scrub_tb_ram.sv
+incdir+dv/chk
+incdir+dv/scrub
dv/scrub/wk_scrub_tb.sv
