[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -I. ipr_tm_arm_queue.v ipr_formal_armq_env.sv --top ipr_formal_armq_env
prep -top ipr_formal_armq_env
memory_map
opt -fast

[files]
../../../rtl/ipr_defs.vh
../../../rtl/ipr_tm_arm_queue.v
ipr_formal_armq_env.sv
