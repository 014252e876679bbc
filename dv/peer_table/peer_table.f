rtl/common/wk_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/switch/wk_voq_pkg.sv
rtl/tl/wk_peer_table.sv
+incdir+dv/chk
dv/chk/wk_peer_table_chk.sv
dv/peer_table/wk_peer_table_model_pkg.sv
dv/peer_table/wk_peer_table_tb.sv
