+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_pair.v
dv/checkers/ipr_ram_pair_chk.sv
dv/unit/ram_pair/tb_ram_pair.sv
