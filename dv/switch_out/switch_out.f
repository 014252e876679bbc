rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/common/wk_discard_if.sv
rtl/common/wk_tlp_if.sv
rtl/common/wk_cell_if.sv
rtl/common/wk_credit_if.sv
rtl/common/wk_fc_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_scrub_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_contain_if.sv
rtl/common/wk_xbar_cfg_if.sv
rtl/prim/wk_prim_pkg.sv
rtl/prim/wk_ram_macro.sv
rtl/prim/wk_ram_1rw.sv
rtl/prim/wk_secded_enc.sv
rtl/prim/wk_secded_dec.sv
rtl/prim/wk_ecc_ram.sv
rtl/prim/wk_fifo.sv
rtl/switch/wk_reasm_ledger_if.sv
rtl/switch/wk_xbar.sv
rtl/switch/wk_reasm_list.sv
rtl/switch/wk_reasm_scan.sv
rtl/switch/wk_reasm_arrive.sv
rtl/switch/wk_reasm_read.sv
rtl/switch/wk_reasm.sv
rtl/switch/wk_reasm_quota.sv
rtl/tl/wk_tl_egress_rsv.sv
rtl/tl/wk_tl_egress_claim.sv
rtl/tl/wk_tl_egress_field.sv
rtl/tl/wk_tl_egress_mps.sv
rtl/tl/wk_tl_egress.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeram7_256x32.sv
dv/macro/fakeram7_128x64.sv
dv/prim/wk_ram_1rw_upset.sv
dv/chk/wk_reasm_chk.sv
dv/chk/wk_tl_egress_chk.sv
dv/chk/wk_tl_egress_field_chk.sv
dv/switch_out/wk_switch_out_pkg.sv
dv/switch_out/wk_switch_out_link.sv
dv/switch_out/wk_switch_out_host.sv
+incdir+dv/chk
dv/switch_out/wk_switch_out_tb.sv
