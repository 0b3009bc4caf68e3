+incdir+rtl
rtl/ipr_canceller.v
dv/unit/canceller/tb_canceller.sv
