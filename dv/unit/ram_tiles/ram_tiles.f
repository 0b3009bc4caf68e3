+incdir+rtl
rtl/ipr_ram_sp.v
rtl/ipr_ram_dp.v
dv/unit/ram_tiles/tb_ram_tiles.sv
