+incdir+rtl
-y rtl
+libext+.v
rtl/ipr_top.v
dv/top/ipr_tb_pkg.sv
dv/top/ipr_tb_axi_mem.sv
dv/top/ipr_tb_axil_master.sv
dv/top/ipr_tb_rx.sv
dv/top/ipr_tb_env.sv
dv/checkers/ipr_top_axil_chk.sv
dv/checkers/ipr_top_axi_chk.sv
dv/checkers/ipr_top_axis_chk.sv
dv/checkers/ipr_top_reset_chk.sv
dv/checkers/ipr_top_bind.sv
dv/top/tests/ipr_t_main_path.sv
dv/top/tests/ipr_t_c0_l14.sv
dv/top/tests/ipr_t_commit.sv
dv/top/tests/ipr_t_report_stall.sv
dv/top/tests/ipr_t_hard_reset.sv
dv/top/tests/ipr_t_soft_reset.sv
dv/top/tests/ipr_t_desc_error.sv
dv/top/tests/ipr_t_write_error.sv
dv/top/tests/ipr_t_reject.sv
dv/top/tests/ipr_t_random.sv
dv/top/tests/ipr_t_layouts.sv
dv/top/tests/ipr_t_stream_body.sv
dv/top/tests/ipr_t_sfn_jump.sv
dv/top/tests/ipr_t_latency_short.sv
dv/top/tests/ipr_t_latency_long.sv
dv/top/tests/ipr_t_random_modes.sv
dv/top/tests/ipr_t_window_edge.sv
dv/top/tests/ipr_t_ncs_zero.sv
dv/top/tests/ipr_t_near_far.sv
dv/top/tests/ipr_t_full_scale.sv
dv/top/tests/ipr_t_desc_change.sv
dv/top/tests/ipr_t_alias.sv
dv/top/tests/ipr_t_strobe_off.sv
dv/top/tests/ipr_t_jump_schedule.sv
