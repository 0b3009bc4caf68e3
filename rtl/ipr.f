+incdir+rtl
rtl/ipr_adm_bound.v
rtl/ipr_adm_timing.v
rtl/ipr_admission.v
rtl/ipr_band_extract.v
rtl/ipr_bx_coef_d3.v
rtl/ipr_bx_coef_hb.v
rtl/ipr_bx_coef_hbs.v
rtl/ipr_bx_delay.v
rtl/ipr_bx_fir.v
rtl/ipr_bx_mixer.v
rtl/ipr_bx_sine_rom.v
rtl/ipr_bx_slip.v
rtl/ipr_canc_est.v
rtl/ipr_canc_ref.v
rtl/ipr_canc_update.v
rtl/ipr_canceller.v
rtl/ipr_combiner.v
rtl/ipr_corr_cmul.v
rtl/ipr_corr_path.v
rtl/ipr_corr_seq.v
rtl/ipr_corr_read.v
rtl/ipr_correlator.v
rtl/ipr_cp_window.v
rtl/ipr_cpw_stream.v
rtl/ipr_csr.v
rtl/ipr_ctx_table.v
rtl/ipr_desc_fetch.v
rtl/ipr_det_bias_rom.v
rtl/ipr_det_emit.v
rtl/ipr_det_lane.v
rtl/ipr_det_marks.v
rtl/ipr_det_mask_rom.v
rtl/ipr_det_peak.v
rtl/ipr_det_prep.v
rtl/ipr_det_records.v
rtl/ipr_det_result.v
rtl/ipr_det_scan.v
rtl/ipr_det_sequencer.v
rtl/ipr_det_sic.v
rtl/ipr_det_window.v
rtl/ipr_detector.v
rtl/ipr_div_iter.v
rtl/ipr_div_pipe.v
rtl/ipr_fft.v
rtl/ipr_fft_cmul.v
rtl/ipr_fft_core.v
rtl/ipr_fft_half_add.v
rtl/ipr_fft_radix4.v
rtl/ipr_fft_sdf_stage.v
rtl/ipr_fft_twiddle.v
rtl/ipr_fft_twiddle_octant.v
rtl/ipr_fifo.v
rtl/ipr_ing_stream.v
rtl/ipr_prof_buf.v
rtl/ipr_ram_dp.v
rtl/ipr_ram_line.v
rtl/ipr_ram_pair.v
rtl/ipr_ram_sp.v
rtl/ipr_report_writer.v
rtl/ipr_rg_inv.v
rtl/ipr_rg_modmul.v
rtl/ipr_rg_share.v
rtl/ipr_rg_table.v
rtl/ipr_root_gen.v
rtl/ipr_rw_issue.v
rtl/ipr_rw_queue.v
rtl/ipr_rw_store.v
rtl/ipr_sc_extract.v
rtl/ipr_slot_timer.v
rtl/ipr_spec_store.v
rtl/ipr_stream_ingest.v
rtl/ipr_tm_arm_queue.v
rtl/ipr_top.v
