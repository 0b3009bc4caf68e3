+incdir+rtl
rtl/ipr_tm_arm_queue.v
dv/checkers/ipr_formal_armq.sv
dv/formal/arm_queue/tb_formal_armq.sv
