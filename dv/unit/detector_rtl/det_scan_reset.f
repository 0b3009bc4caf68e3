+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_det_lane.v
rtl/ipr_det_scan.v
dv/unit/detector_rtl/tb_det_scan_reset.sv
