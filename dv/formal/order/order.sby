[tasks]
np
cpl

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
np: read_slang -D FORMAL wk_pkg.sv wk_voq_pkg.sv wk_order_if.sv wk_sched_if.sv wk_credit_if.sv wk_blk_cfg_if.sv wk_order.sv wk_order_fv.sv --top wk_order_fv -G CLASS=1
cpl: read_slang -D FORMAL wk_pkg.sv wk_voq_pkg.sv wk_order_if.sv wk_sched_if.sv wk_credit_if.sv wk_blk_cfg_if.sv wk_order.sv wk_order_fv.sv --top wk_order_fv -G CLASS=2
setundef -undriven -anyseq
prep -top wk_order_fv

[files]
rtl/common/wk_pkg.sv
rtl/switch/wk_voq_pkg.sv
rtl/common/wk_order_if.sv
rtl/common/wk_sched_if.sv
rtl/common/wk_credit_if.sv
rtl/common/wk_blk_cfg_if.sv
rtl/switch/wk_order.sv
dv/formal/order/wk_order_fv.sv
