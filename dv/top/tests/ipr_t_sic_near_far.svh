task automatic sic_near_far_occasion(int slot, int cookie, int pre_a, real delay_a, real power_a,
                                     int pre_b, real delay_b, real power_b);
  int unsigned desc[256];
  ipr_tb_occ occ;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, SFN0, slot / 2, slot % 2, 4, 0, -1,
                 71, 13, 10);
  env.set_k(desc, 2);
  env.add_ue(desc, 0, pre_a, delay_a, power_a, 8'h0F);
  env.add_ue(desc, 0, pre_b, delay_b, power_b, 8'h0F);
  env.push(desc, occ);
  env.expect_detection(occ, 0, pre_a, delay_a);
  env.expect_detection(occ, 0, pre_b, delay_b);
endtask

task automatic test_sic_near_far();
  env.test_name = "sic_near_far";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();
  ipr_gen_set_noise(-50.0);

  // two preambles of one root 20 dB apart, with K = 2
  sic_near_far_occasion(0, 'h5601, 1, 30.0, -14.0, 5, 200.0, -34.0);
  sic_near_far_occasion(1, 'h5602, 1, 150.0, -34.0, 6, 5.0, -14.0);
  env.publish();

  env.finish();
endtask
