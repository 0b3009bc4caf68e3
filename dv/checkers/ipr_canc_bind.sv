bind ipr_canceller ipr_canc_chk u_canc_chk (.*);
