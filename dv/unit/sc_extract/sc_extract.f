+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_sc_extract.v
rtl/ipr_spec_store.v
dv/unit/corr/corr_tb_pkg.sv
dv/checkers/ipr_corr_store_chk.sv
dv/checkers/ipr_spec_store_chk.sv
dv/checkers/ipr_spec_store_bind.sv
dv/checkers/ipr_corr_extract_chk.sv
dv/unit/sc_extract/tb_sc_extract.sv
