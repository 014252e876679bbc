[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices
smtbmc bitwuzla

[script]
read_slang -D FORMAL wk_pkg.sv wk_voq_pkg.sv wk_scrub_if.sv wk_ecc_ram.sv wk_voq_free.sv wk_voq_free_fv.sv --top wk_voq_free_fv
setundef -undriven -anyseq
prep -top wk_voq_free_fv


[files]
rtl/common/wk_pkg.sv
rtl/switch/wk_voq_pkg.sv
rtl/common/wk_scrub_if.sv
dv/formal/voq_free/wk_ecc_ram.sv
rtl/switch/wk_voq_free.sv
dv/formal/voq_free/wk_voq_free_fv.sv
