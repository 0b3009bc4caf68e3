+incdir+rtl
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_div_iter.v
rtl/ipr_div_pipe.v
rtl/ipr_det_bias_rom.v
rtl/ipr_det_mask_rom.v
rtl/ipr_det_lane.v
rtl/ipr_det_marks.v
rtl/ipr_det_scan.v
rtl/ipr_det_prep.v
rtl/ipr_det_window.v
rtl/ipr_det_peak.v
rtl/ipr_det_result.v
rtl/ipr_det_emit.v
rtl/ipr_det_sic.v
rtl/ipr_det_records.v
rtl/ipr_det_sequencer.v
rtl/ipr_detector.v
dv/checkers/ipr_det_chk.sv
dv/checkers/ipr_det_bind.sv
dv/checkers/ipr_det_sic_chk.sv
dv/checkers/ipr_det_sic_bind.sv
dv/checkers/ipr_det_win_chk.sv
dv/checkers/ipr_det_win_bind.sv
dv/checkers/ipr_det_stage_chk.sv
dv/checkers/ipr_det_stage_bind.sv
dv/checkers/ipr_det_bank_chk.sv
dv/checkers/ipr_det_bank_bind.sv
dv/unit/detector_rtl/tb_det_rtl.sv
dv/unit/detector_rtl/tb_det_near_shift.sv
