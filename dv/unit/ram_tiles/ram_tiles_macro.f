+incdir+rtl
+define+IPR_MACROS
syn/pnr/macro_models.v
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
dv/unit/ram_tiles/tb_ram_tiles.sv
