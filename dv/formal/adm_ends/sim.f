+incdir+rtl
rtl/ipr_adm_timing.v
rtl/ipr_adm_bound.v
rtl/ipr_admission.v
dv/checkers/ipr_adm_chk.sv
dv/checkers/ipr_adm_windows_chk.sv
dv/checkers/ipr_adm_sched_chk.sv
dv/checkers/ipr_adm_order_chk.sv
dv/checkers/ipr_adm_bind.sv
dv/checkers/ipr_formal_ends.sv
dv/checkers/ipr_formal_ends_bind.sv
dv/unit/admission/tb_admission.sv
