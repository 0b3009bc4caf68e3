+incdir+rtl
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_ing_stream.v
rtl/ipr_stream_ingest.v
rtl/ipr_tm_arm_queue.v
rtl/ipr_slot_timer.v
dv/unit/ingest/tb_ing_align.sv
dv/checkers/ipr_front_chk.sv
