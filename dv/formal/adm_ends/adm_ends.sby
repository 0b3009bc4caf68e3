[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -I. ipr_tm_arm_queue.v ipr_slot_timer.v ipr_adm_timing.v ipr_adm_bound.v ipr_admission.v ipr_formal_ends_env.sv --top ipr_formal_ends_env
prep -top ipr_formal_ends_env
memory_map
opt -fast

[files]
../../../rtl/ipr_defs.vh
../../../rtl/ipr_tm_arm_queue.v
../../../rtl/ipr_slot_timer.v
../../../rtl/ipr_adm_timing.v
../../../rtl/ipr_adm_bound.v
../../../rtl/ipr_admission.v
ipr_formal_ends_env.sv
