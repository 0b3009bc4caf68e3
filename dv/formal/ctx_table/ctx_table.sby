[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -I. ipr_ctx_table.v ipr_ram_pair_free.sv ipr_formal_ctx_env.sv --top ipr_formal_ctx_env
prep -top ipr_formal_ctx_env
memory_map
opt -fast

[files]
../../../rtl/ipr_defs.vh
../../../rtl/ipr_ctx_table.v
../common/ipr_ram_pair_free.sv
ipr_formal_ctx_env.sv
