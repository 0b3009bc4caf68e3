bind ipr_root_gen ipr_det_rg_chk u_det_rg_chk (.*);
