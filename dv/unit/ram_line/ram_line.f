+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_line.v
dv/checkers/ipr_ram_line_chk.sv
dv/unit/ram_line/tb_ram_line.sv
