+incdir+rtl
rtl/ipr_csr.v
dv/checkers/ipr_ctrl_csr_chk.sv
dv/unit/csr/tb_csr.sv
