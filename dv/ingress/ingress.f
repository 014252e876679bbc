rtl/common/wk_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/common/wk_fc_if.sv
rtl/common/wk_credit_ret_if.sv
rtl/common/wk_err_if.sv
rtl/common/wk_port_cfg_if.sv
rtl/common/wk_contain_if.sv
rtl/tl/wk_tl_ingress_route.sv
rtl/tl/wk_tl_ingress_credit.sv
rtl/tl/wk_tl_ingress.sv
dv/chk/wk_tl_ingress_chk.sv
dv/ingress/wk_ingress_model_pkg.sv
+incdir+dv/chk
dv/ingress/wk_ingress_tb.sv
