+incdir+rtl
+define+IPR_MACROS
syn/pnr/macro_models.v
rtl/ipr_fifo.v
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_combiner.v
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_pair.v
rtl/ipr_prof_buf.v
dv/unit/corr/corr_tb_pkg.sv
dv/unit/combiner/tb_combiner.sv
dv/checkers/ipr_ctrl_fifo_chk.sv
dv/checkers/ipr_corr_combiner_chk.sv
dv/checkers/ipr_corr_profile_chk.sv
dv/checkers/ipr_ram_pair_chk.sv
