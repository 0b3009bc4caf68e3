bind ipr_tm_arm_queue ipr_formal_ends_age_chk u_formal_ends_age_chk (.*);
