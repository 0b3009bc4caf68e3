bind ipr_det_sic ipr_det_sic_chk u_sic_chk (.*);
