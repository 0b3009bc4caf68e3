// 25 dB as an 8.8 value
localparam int GAMMA_25DB = 'h013C3A;

// four roots of 16 preambles, one strong preamble on frequency occasion 0
task automatic gamma_occasion(int k_slot, int l0, int pre, int k, int cookie,
                              output ipr_tb_occ occ);
  int unsigned desc[256];
  int num = env.rx.plan_slot[k_slot];
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, env.rx.plan_sfn[k_slot], num / 2,
                 num % 2, l0, 0, -1, 37, 8, 64);
  if (ipr_desc_field(desc, "NROOT") != 4)
    env.fail("testbench: preamble table does not use 4 roots");
  env.set_k(desc, k);
  env.add_ue(desc, 0, pre, 8.0 * (pre % 8), -10.0, 8'h0F);
  env.push(desc, occ);
  env.expect_detection(occ, 0, pre, 8.0 * (pre % 8));
endtask

task automatic test_sic_gamma();
  int pres[4] = '{3, 21, 40, 62};
  int ks[4] = '{1, 4, 1, 4};
  ipr_tb_occ all[$];
  ipr_tb_occ occ;
  int first;

  env.test_name = "sic_gamma";
  env.watchdog_cycles = 1_600_000;
  env.bring_up();
  env.check_gamma_values();
  ipr_gen_set_noise(-52.0);

  // gamma over 4L/3, applied at the next strobe
  env.stage(REG_GAMMA, GAMMA_25DB);
  env.commit();
  while (env.commit_pending) env.wait_cycles(1000);
  env.wait_cycles(2000);
  env.check_gamma_values(GAMMA_25DB, GAMMA_25DB);

  // one strong preamble on each root slot in turn
  first = env.rx.slot_of_cycle(env.cycle) + 1;
  foreach (pres[i]) begin
    gamma_occasion(first + i / 2, 2 + 6 * (i % 2), pres[i], ks[i], 'h5400 + i, occ);
    all.push_back(occ);
  end
  env.publish();
  env.drain();

  // cancelled against its own profile's noise, although under gamma over the occasion's noise
  foreach (all[i]) begin
    rec_t rec;
    real level;
    env.model_record(all[i], 0, rec);
    level = 10.0 * $log10(real'(rec[9+2*pres[i]]) / real'(rec[6] == 0 ? 1 : rec[6]));
    $display("sic_gamma: occasion %0d, preamble %0d at %0.1f dB over the occasion's first-search noise, cancelled {%s}",
             all[i].dindex, pres[i], level, env.cancelled_text(rec));
    if (!ipr_rec_cancelled(rec, pres[i]))
      env.fail($sformatf("testbench: occasion %0d, the model does not cancel preamble %0d",
                         all[i].dindex, pres[i]));
    if (level >= 25.0)
      env.fail($sformatf("testbench: occasion %0d, preamble %0d already %0.1f dB over the occasion's noise",
                         all[i].dindex, pres[i], level));
  end
  env.report_end();
endtask
