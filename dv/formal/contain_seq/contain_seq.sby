[tasks]
bounds
turns

[options]
bounds: mode prove
bounds: depth 20
turns: mode bmc
turns: depth 26
timeout 300

[engines]
smtbmc yices

[script]
bounds: read_slang -D FORMAL wk_pkg.sv wk_reg_pkg.sv wk_tmr_reg.sv wk_contain_seq.sv wk_contain_seq_fv.sv --top wk_contain_seq_fv
turns: read_slang -D FORMAL -D TURNS wk_pkg.sv wk_reg_pkg.sv wk_tmr_reg.sv wk_contain_seq.sv wk_contain_seq_fv.sv --top wk_contain_seq_fv
prep -top wk_contain_seq_fv
memory_map

[files]
rtl/common/wk_pkg.sv
rtl/common/wk_reg_pkg.sv
rtl/prim/wk_tmr_reg.sv
rtl/contain/wk_contain_seq.sv
dv/formal/contain_seq/wk_contain_seq_fv.sv
