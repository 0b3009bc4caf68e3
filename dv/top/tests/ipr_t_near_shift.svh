localparam real NEAR_SHIFT_STRONG = 20.0 * $log10(3000.0 / 32768.0);

// one root, a strong undelayed preamble and a weaker one on another shift
task automatic near_shift_occasion(int slot, int l0, int cookie, int ncs, int npre, int k,
                                   int strong_pre, int weak_pre, real below, real delay);
  int unsigned desc[256];
  ipr_tb_occ occ;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 92, ncs, npre);
  env.set_k(desc, k);
  env.add_ue(desc, 0, strong_pre, 0.0, NEAR_SHIFT_STRONG, 8'h0F);
  env.add_ue(desc, 0, weak_pre, delay, NEAR_SHIFT_STRONG - below, 8'h0F);
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT) env.fail($sformatf("occasion %0d not accepted", occ.dindex));
  occ.delay_tol = 2.0;
  env.expect_detection(occ, 0, strong_pre, 0.0);
  env.expect_detection(occ, 0, weak_pre, delay);
endtask

// three occasions a slot, at symbols 2, 6 and 10
task automatic near_shift_next(ref int index, input int ncs, input int npre, input int k,
                               input int strong_pre, input int weak_pre, input real below,
                               input real delay);
  near_shift_occasion(index / 3, 2 + 4 * (index % 3), 'h4A00 + index, ncs, npre, k, strong_pre,
                      weak_pre, below, delay);
  index++;
endtask

task automatic test_near_shift();
  real ncs69_delays[5] = '{740.0, 800.0, 860.0, 920.0, 980.0};
  real ncs34_delays[4] = '{330.0, 365.0, 400.0, 430.0};
  real ncs34_close_delays[3] = '{330.0, 380.0, 430.0};
  real lag105_delays[3] = '{390.0, 415.0, 440.0};
  real lag93_delays[3] = '{230.0, 250.0, 270.0};
  int index = 0;

  env.test_name = "near_shift";
  env.watchdog_cycles = 4_000_000;
  env.bring_up();

  // 5 LSB rms in I and in Q
  ipr_gen_set_noise(10.0 * $log10(2.0 * 25.0 / 1073741824.0));

  // the main lobe of C_v = 0 at lag 0 reaches the last bin of the window of C_v = 69
  foreach (ncs69_delays[i]) near_shift_next(index, 69, 2, 0, 0, 1, 15.0, ncs69_delays[i]);

  // the same next to the window of C_v = 34, 15 and 6 dB down
  foreach (ncs34_delays[i]) near_shift_next(index, 34, 4, 0, 0, 1, 15.0, ncs34_delays[i]);
  foreach (ncs34_close_delays[i])
    near_shift_next(index, 34, 4, 0, 0, 1, 6.0, ncs34_close_delays[i]);

  // C_v = 34 at lag 105, whose highest bin lies in the window of C_v = 68
  foreach (lag105_delays[i]) near_shift_next(index, 34, 4, 0, 1, 2, 20.0, lag105_delays[i]);

  // C_v = 46 at lag 93, whose highest bin lies in the window of C_v = 69
  foreach (lag93_delays[i]) near_shift_next(index, 23, 6, 0, 2, 3, 15.0, lag93_delays[i]);

  // shifts that are not neighbours
  near_shift_next(index, 34, 4, 0, 0, 2, 15.0, 350.0);
  near_shift_next(index, 34, 4, 0, 0, 2, 15.0, 420.0);
  near_shift_next(index, 34, 4, 0, 2, 1, 20.0, 340.0);
  near_shift_next(index, 34, 4, 0, 2, 1, 20.0, 410.0);

  // the neighbours again with the strong preamble cancelled
  near_shift_next(index, 69, 2, 1, 0, 1, 15.0, 860.0);
  near_shift_next(index, 34, 4, 1, 0, 1, 15.0, 380.0);
  near_shift_next(index, 34, 4, 1, 1, 2, 20.0, 415.0);
  near_shift_next(index, 23, 6, 1, 2, 3, 15.0, 250.0);
  env.publish();

  // nine slots of occasions take longer than the default drain
  env.drain(4_000_000);
  env.report_end();
endtask
