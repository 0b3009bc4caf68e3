+incdir+rtl
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_det_prep.v
dv/unit/detector_rtl/tb_det_prep_walk.sv
dv/unit/detector_rtl/tb_det_prep_walk_lat3.sv
