bind ipr_detector ipr_det_chk u_det_chk (.*);
