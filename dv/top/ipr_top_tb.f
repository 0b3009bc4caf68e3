+incdir+rtl
+incdir+dv/top/tests
-y rtl
+libext+.v
rtl/ipr_top.v
dv/top/ipr_tb_pkg.sv
dv/top/ipr_tb_axi_mem.sv
dv/top/ipr_tb_axil_master.sv
dv/top/ipr_tb_rx.sv
dv/top/ipr_tb_env.sv
dv/top/ipr_tb_top.sv
dv/checkers/ipr_top_axil_chk.sv
dv/checkers/ipr_top_axi_chk.sv
dv/checkers/ipr_top_axis_chk.sv
dv/checkers/ipr_top_reset_chk.sv
dv/checkers/ipr_top_bind.sv
-f dv/checkers/ipr_top_unit.f
