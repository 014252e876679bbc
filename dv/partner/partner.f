+incdir+dv/partner
rtl/common/wk_pkg.sv
dv/model/wk_tb_pkg.sv
dv/bfm/wk_lp_pkg.sv
dv/bfm/wk_lp_phy.sv
dv/bfm/wk_lp_dll.sv
dv/bfm/wk_lp_endpoint.sv
dv/partner/wk_partner_tb.sv
