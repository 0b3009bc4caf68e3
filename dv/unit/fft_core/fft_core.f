+incdir+rtl
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_fft_twiddle_octant.v
rtl/ipr_fft_twiddle.v
rtl/ipr_fft_cmul.v
rtl/ipr_fft_half_add.v
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_line.v
rtl/ipr_fft_sdf_stage.v
rtl/ipr_fft_radix4.v
rtl/ipr_fft_core.v
dv/checkers/ipr_fft_core_checker.sv
dv/checkers/ipr_ram_line_chk.sv
dv/unit/fft_core/tb_fft_core.sv
