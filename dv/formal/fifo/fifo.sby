[tasks]
depth4
depth2

[options]
mode prove
depth4: depth 8
depth2: depth 6

[engines]
smtbmc yices

[script]
plugin -i slang
depth4: read_slang -I. ipr_fifo.v ipr_formal_fifo_env.sv --top ipr_formal_fifo_env -G DEPTH=4
depth2: read_slang -I. ipr_fifo.v ipr_formal_fifo_env.sv --top ipr_formal_fifo_env -G DEPTH=2
prep -top ipr_formal_fifo_env

[files]
../../../rtl/ipr_fifo.v
ipr_formal_fifo_env.sv
