// one root, four preambles with zones of 34, so lags 34 to 36 lie in no zone
task automatic gap_shift_occasion(int slot, int l0, real delay, int cookie);
  int unsigned desc[256];
  ipr_tb_occ occ;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 92, 34, 4);
  env.add_ue(desc, 0, 3, delay, 20.0 * $log10(1500.0 / 32768.0), 8'h0F);
  env.push(desc, occ);
  occ.delay_tol = 2.0;
  env.expect_detection(occ, 0, 3, delay);
endtask

task automatic test_gap_shift();
  env.test_name = "gap_shift";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();

  // 5 LSB rms in I and in Q
  ipr_gen_set_noise(10.0 * $log10(2.0 * 25.0 / 1073741824.0));

  // the last shift, C_v = 102, whose window starts at lag 37 after the gap
  gap_shift_occasion(0, 4, 0.0, 'h601);
  gap_shift_occasion(0, 8, 1.0, 'h602);
  gap_shift_occasion(1, 2, 2.5, 'h603);
  gap_shift_occasion(1, 8, 4.0, 'h604);
  env.publish();

  env.finish();
endtask
