rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_scrub_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_mmio_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_credit_ret_if.sv
rtl/common/wk_tag_if.sv
rtl/common/wk_discard_if.sv
-f rtl/prim.f
-f rtl/prim_sim_macros.f
rtl/host/wk_host_pkg.sv
rtl/host/wk_host_decode.sv
rtl/host/wk_host_sub_wr.sv
rtl/host/wk_host_sub_rd.sv
rtl/host/wk_host_rdctl.sv
rtl/host/wk_host_cpl.sv
rtl/host/wk_host_rdbuf.sv
rtl/host/wk_host_mgr.sv
rtl/host/wk_host_mark_fifo.sv
rtl/host/wk_host_dmard.sv
rtl/host/wk_host_cplgen.sv
rtl/host/wk_host_mux.sv
rtl/host/wk_host_mmio.sv
rtl/host/wk_host_bridge.sv
dv/chk/wk_host_bridge_chk.sv
dv/chk/wk_host_bridge_chk_dma.sv
dv/chk/wk_host_bridge_chk_np.sv
dv/chk/wk_host_bridge_chk_rd.sv
dv/host/wk_host_tb_pkg.sv
+incdir+dv/chk
dv/host/wk_host_tb.sv
