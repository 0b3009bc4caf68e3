+incdir+rtl
rtl/ipr_fifo.v
rtl/ipr_rg_share.v
dv/unit/corr/tb_rg_share.sv
dv/checkers/ipr_ctrl_fifo_chk.sv
dv/checkers/ipr_corr_rg_share_chk.sv
