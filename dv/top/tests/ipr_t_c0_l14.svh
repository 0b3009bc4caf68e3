task automatic test_c0_l14();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int lsym, t_sym, cp_ext, seq_start, last, arm;

  env.test_name = "c0_l14";
  env.watchdog_cycles = 950_000;
  env.bring_up();
  ipr_gen_set_noise(-45.0);

  // symbol 14 starts on the 0.5 ms instant, so the prefix gains 64 samples
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h0C14, SFN0, 0, 1, 0, 0, -1, 29, 2, 64);
  void'(ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm));
  if (lsym != 14 || t_sym != SLOT_SAMPLES || cp_ext != ipr_desc_field(desc, "CP") + 64)
    env.fail($sformatf("model timing of l = 14: l %0d t_sym %0d CP' %0d CP %0d", lsym, t_sym,
                       cp_ext, ipr_desc_field(desc, "CP")));
  env.add_ue(desc, 0, 12, 0.0, -18.0, 8'h01);
  env.submit(desc, occ);
  occ.single_pre[0] = 12;

  env.finish();
endtask
