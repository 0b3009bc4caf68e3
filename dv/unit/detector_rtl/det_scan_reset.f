+incdir+rtl
rtl/ipr_ram_sp.v
rtl/ipr_det_lane.v
rtl/ipr_det_scan.v
dv/unit/detector_rtl/tb_det_scan_reset.sv
