+incdir+rtl
rtl/ipr_tm_arm_queue.v
rtl/ipr_slot_timer.v
dv/unit/slot_timer/tb_tm.sv
dv/checkers/ipr_front_chk.sv
dv/checkers/ipr_formal_armq.sv
