+incdir+rtl
rtl/ipr_bx_sine_rom.v
rtl/ipr_bx_coef_hb.v
rtl/ipr_bx_coef_d3.v
rtl/ipr_bx_coef_hbs.v
rtl/ipr_bx_delay.v
rtl/ipr_bx_mixer.v
rtl/ipr_bx_fir.v
rtl/ipr_bx_slip.v
rtl/ipr_band_extract.v
dv/checkers/ipr_front_slip_chk.sv
dv/unit/band_extract/tb_bx.sv
