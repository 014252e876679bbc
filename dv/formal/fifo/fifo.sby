[tasks]
depth4
depth2

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL wk_fifo.sv wk_fifo_fv.sv --top wk_fifo_fv -G DEPTH=4
depth2: read_slang -D FORMAL wk_fifo.sv wk_fifo_fv.sv --top wk_fifo_fv -G DEPTH=2
prep -top wk_fifo_fv
memory_map

[files]
rtl/prim/wk_fifo.sv
dv/formal/fifo/wk_fifo_fv.sv
