// frame 0 follows frame 1023 in the warm-up slot when frame is 0
task automatic test_main_path(int frame);
  int unsigned desc[256];
  ipr_tb_occ occ;

  env.test_name = frame == 0 ? "sfn_wrap" : "main_path";
  env.watchdog_cycles = 850_000;
  env.bring_up(frame, 0);
  ipr_gen_set_noise(-45.0);

  // C0 at symbol 2 of slot 0
  void'(ipr_desc_build(desc, FMT_C0, SCS_30K, L_139, 0, 0, 8'h01, 'h1C0));
  void'(ipr_desc_set_time(desc, frame, 0, 0, 2, 0, -1));
  void'(ipr_desc_set_preambles(desc, 17, 2, 64));
  void'(ipr_gen_add_ue(desc, 0, 5, 0.0, -18.0, 0.0, 1, 8'h01));
  env.push(desc, occ);
  occ.single_pre[0] = 5;

  // A1 at symbol 8 of slot 0
  void'(ipr_desc_build(desc, FMT_A1, SCS_30K, L_139, 0, 0, 8'h01, 'h1A1));
  void'(ipr_desc_set_time(desc, frame, 0, 0, 8, 0, -1));
  void'(ipr_desc_set_preambles(desc, 17, 2, 64));
  void'(ipr_gen_add_ue(desc, 0, 41, 0.0, -18.0, 0.0, 1, 8'h01));
  env.push(desc, occ);
  occ.single_pre[0] = 41;
  env.publish();

  env.drain();
  env.check_counter(REG_CNT_ACCEPT, 2, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, 0, "CNT_REJECT");
  env.check_counter(REG_CNT_RECORD, 2, "CNT_RECORD");
  env.expect_reg(REG_INT_STATUS, 1 << INT_RECORD, 1 << INT_RECORD, "INT_STATUS.RECORD");
  if (!env.irq) env.fail("irq low with RECORD pending and enabled");
  env.wr(REG_INT_STATUS, 32'hFF);
  env.wait_cycles(4);
  if (env.irq) env.fail("irq high after every INT_STATUS bit was cleared");
  env.report_end();
endtask
