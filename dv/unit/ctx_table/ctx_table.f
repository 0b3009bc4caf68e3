+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_pair.v
rtl/ipr_ctx_table.v
dv/checkers/ipr_ram_pair_chk.sv
dv/checkers/ipr_ctrl_ctx_chk.sv
dv/unit/ctx_table/tb_ctx_table.sv
