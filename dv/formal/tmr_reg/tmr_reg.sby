[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D FORMAL wk_tmr_reg.sv wk_tmr_reg_fv.sv --top wk_tmr_reg_fv
prep -top wk_tmr_reg_fv

[files]
rtl/prim/wk_tmr_reg.sv
dv/formal/tmr_reg/wk_tmr_reg_fv.sv
