+incdir+rtl
+define+IPR_MACROS
syn/pnr/macro_models.v
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_cpw_stream.v
rtl/ipr_cp_window.v
dv/checkers/ipr_cpw_checker.sv
dv/unit/cp_window/tb_cp_window.sv
