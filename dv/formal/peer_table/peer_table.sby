[options]
mode prove
timeout 200

[engines]
abc pdr

[script]
read_slang -D FORMAL wk_pkg.sv wk_voq_pkg.sv wk_tlp_if.sv wk_peer_table.sv wk_peer_table_fv.sv --top wk_peer_table_fv
prep -top wk_peer_table_fv
memory_map

[files]
rtl/common/wk_pkg.sv
rtl/switch/wk_voq_pkg.sv
rtl/common/wk_tlp_if.sv
rtl/tl/wk_peer_table.sv
dv/formal/peer_table/wk_peer_table_fv.sv
