[options]
mode prove
depth 2
timeout 200

[engines]
smtbmc yices

[script]
read_slang -D FORMAL wk_pkg.sv wk_sched_sum.sv wk_sched_grant.sv wk_sched_grant_fv.sv --top wk_sched_grant_fv
prep -top wk_sched_grant_fv


[files]
rtl/common/wk_pkg.sv
rtl/switch/wk_sched_sum.sv
rtl/switch/wk_sched_grant.sv
dv/formal/sched_grant/wk_sched_grant_fv.sv
