+incdir+rtl
rtl/ipr_div_iter.v
rtl/ipr_div_pipe.v
dv/unit/detector/tb_det_div.sv
