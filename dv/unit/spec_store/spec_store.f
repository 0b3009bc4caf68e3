+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_spec_store.v
dv/checkers/ipr_corr_store_chk.sv
dv/checkers/ipr_spec_store_chk.sv
dv/checkers/ipr_spec_store_bind.sv
dv/unit/spec_store/tb_spec_store.sv
