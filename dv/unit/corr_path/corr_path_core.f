+incdir+rtl
rtl/ipr_fifo.v
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_sc_extract.v
rtl/ipr_spec_store.v
rtl/ipr_corr_cmul.v
rtl/ipr_corr_seq.v
rtl/ipr_corr_read.v
rtl/ipr_correlator.v
rtl/ipr_combiner.v
rtl/ipr_ram_pair.v
rtl/ipr_prof_buf.v
rtl/ipr_corr_path.v
dv/unit/corr/corr_tb_pkg.sv
rtl/ipr_fft_twiddle_octant.v
rtl/ipr_fft_twiddle.v
rtl/ipr_fft_cmul.v
rtl/ipr_fft_half_add.v
rtl/ipr_ram_line.v
rtl/ipr_fft_sdf_stage.v
rtl/ipr_fft_radix4.v
rtl/ipr_fft_core.v
dv/unit/corr_path/tb_corr_path.sv
dv/checkers/ipr_ctrl_fifo_chk.sv
dv/checkers/ipr_ram_line_chk.sv
dv/checkers/ipr_corr_store_chk.sv
dv/checkers/ipr_corr_store_bind.sv
dv/checkers/ipr_corr_share_chk.sv
dv/checkers/ipr_spec_store_chk.sv
dv/checkers/ipr_spec_store_bind.sv
dv/checkers/ipr_corr_extract_chk.sv
dv/checkers/ipr_corr_correlator_chk.sv
dv/checkers/ipr_corr_combiner_chk.sv
dv/checkers/ipr_corr_profile_chk.sv
dv/checkers/ipr_ram_pair_chk.sv
dv/checkers/ipr_fft_core_checker.sv
dv/checkers/ipr_corr_stage_chk.sv
