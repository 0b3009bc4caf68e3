task automatic layouts_occasion(int fmt, int subframe, int nslot, int nt, int ndur, int pre,
                                real delay, int cookie);
  int unsigned desc[256];
  ipr_tb_occ occ;
  env.make_short(desc, fmt, SCS_30K, 0, 8'h05, cookie, SFN0, subframe, nslot, 0, nt, ndur, 23, 4,
                 64);
  env.add_ue(desc, 0, pre, delay, -18.0, 8'h05);
  env.push(desc, occ);
  occ.single_pre[0] = pre;
  occ.single_delay[0] = delay;
endtask

task automatic test_layouts();
  env.test_name = "layouts";
  env.watchdog_cycles = 1_750_000;
  env.bring_up(SFN0, 1);
  ipr_gen_set_noise(-42.0);

  // configuration 76, A3 at l = 0, 6, 14 and 20 of subframe 1
  for (int nslot = 0; nslot < 2; nslot++)
    for (int nt = 0; nt < 2; nt++)
      layouts_occasion(FMT_A3, 1, nslot, nt, 6, 10 * (2 * nslot + nt) + 1, 0.0,
                       'h7600 + 2 * nslot + nt);

  // configuration 149, C0 at l = 14 to 26 of subframe 2
  for (int nt = 0; nt < 7; nt++)
    layouts_occasion(FMT_C0, 2, 1, nt, 2, 5 + 8 * nt, real'(nt) * 5.0, 'h1490 + nt);
  env.publish();
  env.finish();
endtask
