+incdir+rtl
rtl/ipr_ram_dp.v
dv/checkers/ipr_ram_dp_chk.sv
rtl/ipr_rg_table.v
rtl/ipr_canc_est.v
rtl/ipr_canc_ref.v
rtl/ipr_canc_update.v
rtl/ipr_canceller.v
dv/checkers/ipr_canc_chk.sv
dv/checkers/ipr_canc_bind.sv
dv/unit/canceller/tb_canceller.sv
