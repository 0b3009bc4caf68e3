+incdir+rtl
rtl/ipr_tm_arm_queue.v
dv/checkers/ipr_formal_armq.sv
dv/checkers/ipr_formal_ends.sv
dv/formal/adm_ends/ipr_formal_ends_age_bind.sv
dv/formal/arm_queue/tb_formal_armq.sv
