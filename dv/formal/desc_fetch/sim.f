+incdir+rtl
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_fifo.v
dv/checkers/ipr_ctrl_fifo_chk.sv
rtl/ipr_desc_fetch.v
dv/checkers/ipr_ctrl_fetch_chk.sv
dv/checkers/ipr_formal_fetch.sv
dv/unit/desc_fetch/tb_desc_fetch.sv
