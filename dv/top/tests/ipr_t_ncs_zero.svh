task automatic test_ncs_zero();
  int unsigned desc[256];
  ipr_tb_occ occ;

  env.test_name = "ncs_zero";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();
  ipr_gen_set_noise(-42.0);

  // six roots with one preamble each, delay far into the profile
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h03, 'h2001, SFN0, 0, 0, 4, 0, -1, 45, 0, 6);
  env.add_ue(desc, 0, 2, 1000.25, -18.0, 8'h03);
  env.push(desc, occ);
  env.expect_detection(occ, 0, 2, 1000.25);

  // FDM 2, first and last root
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'hF0, 'h2002, SFN0, 0, 0, 10, 0, -1, 88, 0, 3);
  env.add_ue(desc, 1, 2, 12.5, -18.0, 8'hF0);
  env.add_ue(desc, 0, 0, 2000.0, -18.0, 8'hF0);
  env.push(desc, occ);
  env.expect_detection(occ, 1, 2, 12.5);
  env.expect_detection(occ, 0, 0, 2000.0);

  // L = 1151 in the wide 15 kHz mode
  env.make_occasion(desc, FMT_A1, SCS_15K, L_1151, 1, 0, 8'h11, 'h2003, SFN0, 1, 0, 2, 300, 0,
                    2);
  env.add_ue(desc, 0, 1, 500.0, -18.0, 8'h11);
  env.push(desc, occ);
  env.expect_detection(occ, 0, 1, 500.0);
  env.publish();

  env.finish();
endtask
