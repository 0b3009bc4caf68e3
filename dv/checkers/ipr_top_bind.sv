bind ipr_top ipr_top_axil_chk u_axil_chk (.*);
bind ipr_top ipr_top_axi_chk u_axi_chk (.*);
bind ipr_top ipr_top_axis_chk u_axis_chk (.*);
bind ipr_top ipr_top_reset_chk u_reset_chk (.*);
