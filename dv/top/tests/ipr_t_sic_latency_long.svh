// format 0, FDM 1, 8 streams, 8 roots, K = 4, five UEs so that four are cancelled
task automatic test_sic_latency_long();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int pres[5] = '{3, 17, 30, 44, 58};
  real powers[5] = '{-22.0, -24.0, -26.0, -28.0, -30.0};

  env.test_name = "sic_latency_long";
  env.watchdog_cycles = 1_800_000;
  env.bring_up(SFN0, 1);
  ipr_gen_set_noise(-40.0);

  if (ipr_desc_build(desc, FMT_0, SCS_1K25, L_839, 0, 0, 8'hFF, 'h5B00) != 0)
    env.fail("testbench: format 0 cannot be built");
  void'(ipr_desc_set_time(desc, SFN0, 1, 0, 0, 0, -1));
  void'(ipr_desc_set_bin(desc, 0, -420));
  if (ipr_desc_set_preambles(desc, 129, 104, 64) != 8)
    env.fail("testbench: format 0 table does not use 8 roots");
  env.set_k(desc, 4);
  foreach (pres[i]) env.add_ue(desc, 0, pres[i], 20.0 * i, powers[i], 8'hFF);
  env.push(desc, occ);
  // a sequence sample is 117 samples, so the delays are not held to one sample
  foreach (pres[i]) env.expect_detection(occ, 0, pres[i]);
  env.publish();
  env.drain();

  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("occasion %0d: %s, model bound %0d", occ.dindex, reason_name(occ.reason),
                       occ.bound));
  if (occ.bound > LONG_TARGET)
    env.fail($sformatf("model bound %0d exceeds %0d", occ.bound, LONG_TARGET));
  if (env.worst_long > LONG_TARGET)
    env.fail($sformatf("latency %0d clocks exceeds %0d", env.worst_long, LONG_TARGET));
  $display("MEASURE sic_latency_long worst record %0d clocks, model bound %0d clocks, target %0d",
           env.worst_long, occ.bound, LONG_TARGET);
  env.report_end();
endtask
