// a dominant preamble on frequency occasion 0 and a weak one beside it, so the residual of
// fo 0 needs a larger normalisation shift than the stored spectrum
task automatic shift_occasion(int slot, int l0, real power, int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'h0F, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 37, 8, 64);
  env.set_k(desc, 1);
  env.add_ue(desc, 0, 5, 40.0, power, 8'h0F);
  env.add_ue(desc, 0, 20, 100.0, -30.0, 8'h0F);
  env.add_ue(desc, 1, 33, 60.0, -24.0, 8'h0F);
  env.push(desc, occ);
  env.expect_detection(occ, 0, 5, 40.0);
  env.expect_detection(occ, 0, 20, 100.0);

  // no detection list for fo 1: the dominant UE leaks into it and is detected there at its own
  // index near full scale, with or without cancellation, as in the model
endtask

task automatic test_sic_shift();
  real powers[6] = '{-3.0, -6.0, -9.0, -12.0, -15.0, -18.0};
  ipr_tb_occ all[$];
  ipr_tb_occ occ;

  env.test_name = "sic_shift";
  env.watchdog_cycles = 1_300_000;
  env.bring_up();
  ipr_gen_set_noise(-50.0);

  foreach (powers[i]) begin
    shift_occasion(i / 3, 2 + 4 * (i % 3), powers[i], 'h5300 + i, occ);
    all.push_back(occ);
  end
  env.publish();
  env.drain();

  // the first search's exponent differs from the second's, and the entry carries the first
  foreach (all[i]) begin
    rec_t rec;
    int exp1;
    int exp2;
    env.model_record(all[i], 0, rec);
    exp1 = $signed(rec[7][7:0]);
    exp2 = $signed(rec[5][7:0]);
    $display("sic_shift: occasion %0d at %0.0f dBFS, EXP1 %0d, EXP %0d, cancelled {%s}",
             all[i].dindex, powers[i], exp1, exp2, env.cancelled_text(rec));
    if (!ipr_rec_cancelled(rec, 5))
      env.fail($sformatf("testbench: occasion %0d, the model does not cancel preamble 5",
                         all[i].dindex));
    if (exp1 == exp2)
      env.fail($sformatf("testbench: occasion %0d, the exponent does not change (%0d)",
                         all[i].dindex, exp1));
  end
  env.report_end();
endtask
