+define+IPR_CHK_TOP
dv/checkers/ipr_ram_sp_chk.sv
dv/checkers/ipr_ram_dp_chk.sv
dv/checkers/ipr_ram_line_chk.sv
dv/checkers/ipr_ram_pair_chk.sv
dv/checkers/ipr_front_chk.sv
dv/checkers/ipr_front_slip_chk.sv
dv/checkers/ipr_cpw_checker.sv
dv/checkers/ipr_fft_core_checker.sv
dv/checkers/ipr_corr_store_chk.sv
dv/checkers/ipr_corr_store_bind.sv
dv/checkers/ipr_spec_store_chk.sv
dv/checkers/ipr_spec_store_bind.sv
dv/checkers/ipr_corr_extract_chk.sv
dv/checkers/ipr_corr_correlator_chk.sv
dv/checkers/ipr_corr_combiner_chk.sv
dv/checkers/ipr_corr_profile_chk.sv
dv/checkers/ipr_corr_stage_chk.sv
dv/checkers/ipr_corr_stage_bind.sv
dv/checkers/ipr_corr_share_chk.sv
dv/checkers/ipr_corr_rg_share_chk.sv
dv/checkers/ipr_det_chk.sv
dv/checkers/ipr_det_bind.sv
dv/checkers/ipr_det_win_chk.sv
dv/checkers/ipr_det_win_bind.sv
dv/checkers/ipr_det_stage_chk.sv
dv/checkers/ipr_det_stage_bind.sv
dv/checkers/ipr_det_rg_chk.sv
dv/checkers/ipr_det_rg_bind.sv
dv/checkers/ipr_det_bank_chk.sv
dv/checkers/ipr_det_bank_bind.sv
dv/checkers/ipr_det_sic_chk.sv
dv/checkers/ipr_det_sic_bind.sv
dv/checkers/ipr_canc_chk.sv
dv/checkers/ipr_canc_bind.sv
dv/checkers/ipr_adm_chk.sv
dv/checkers/ipr_adm_windows_chk.sv
dv/checkers/ipr_adm_sched_chk.sv
dv/checkers/ipr_adm_order_chk.sv
dv/checkers/ipr_adm_bind.sv
dv/checkers/ipr_ctrl_csr_chk.sv
dv/checkers/ipr_ctrl_ctx_chk.sv
dv/checkers/ipr_ctrl_fetch_chk.sv
dv/checkers/ipr_ctrl_fifo_chk.sv
dv/checkers/ipr_ctrl_writer_chk.sv
dv/checkers/ipr_formal_fifo.sv
dv/checkers/ipr_formal_ctx.sv
dv/checkers/ipr_formal_armq.sv
dv/checkers/ipr_formal_fetch.sv
dv/checkers/ipr_formal_writer.sv
