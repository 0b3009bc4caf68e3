+incdir+rtl
rtl/ipr_rg_table.v
rtl/ipr_rg_modmul.v
rtl/ipr_rg_inv.v
rtl/ipr_root_gen.v
dv/checkers/ipr_det_rg_chk.sv
dv/checkers/ipr_det_rg_bind.sv
dv/unit/root_gen/tb_root_gen.sv
