+incdir+rtl
dv/unit/detector/tb_det_model.sv
