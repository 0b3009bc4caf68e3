task automatic test_desc_error();
  int unsigned desc[256];
  int unsigned value;
  ipr_tb_occ occ;
  longint start;

  env.test_name = "desc_error";
  env.watchdog_cycles = 1_150_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h900, SFN0, 0, 0, 2, 0, -1, 11, 2, 64);
  env.add_ue(desc, 0, 1, 0.0, -20.0, 8'h01);
  env.submit(desc, occ);
  occ.single_pre[0] = 1;
  start = env.cycle;
  do env.rd(REG_DESC_CONS, value); while (value != 1 && env.cycle - start < 20_000);

  // a beat of descriptor 1 answers SLVERR
  env.mem.read_error_at[env.DESC_BASE + ENTRY_BYTES + 16 * 9] = 1;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h901, SFN0, 0, 0, 6, 0, -1, 11, 2, 64);
  env.push_unread(desc);
  env.publish();
  env.wait_cycles(3000);
  env.expect_reg(REG_STATUS, 1 << ST_DESC_HALT, 1 << ST_DESC_HALT, "DESC_HALT");
  env.expect_reg(REG_INT_STATUS, 1 << INT_DESC_ERR, 1 << INT_DESC_ERR, "INT_STATUS.DESC_ERR");
  env.expect_reg(REG_DESC_CONS, 1, 'hFFFF, "DESC_CONS at the failed descriptor");
  if (!env.irq) env.fail("irq low with DESC_ERR pending and enabled");

  // halted, so a further descriptor waits, then the queue reset flushes both
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h902, SFN0, 0, 0, 8, 0, -1, 11, 2, 64);
  env.push_unread(desc);
  env.publish();
  env.wait_cycles(3000);
  env.expect_reg(REG_DESC_CONS, 1, 'hFFFF, "DESC_CONS while halted");
  env.mem.clear_errors();
  env.wr(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_QRESET));
  env.expect_reg(REG_CTRL, 1 << CTRL_ENABLE, (1 << CTRL_ENABLE) | (1 << CTRL_QRESET), "CTRL");
  env.expect_reg(REG_STATUS, 0, 1 << ST_DESC_HALT, "DESC_HALT after QRESET");
  env.expect_reg(REG_DESC_CONS, 3, 'hFFFF, "DESC_CONS after QRESET");
  env.wr(REG_INT_STATUS, 1 << INT_DESC_ERR);
  env.expect_reg(REG_INT_STATUS, 0, 1 << INT_DESC_ERR, "DESC_ERR after W1C");

  // the queue resumes
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h903, SFN0, 1, 0, 2, 0, -1, 11, 2, 64);
  env.add_ue(desc, 0, 2, 0.0, -20.0, 8'h01);
  env.push(desc, occ);
  occ.single_pre[0] = 2;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h904, SFN0, 1, 0, 6, 0, -1, 11, 2, 64);
  env.add_ue(desc, 0, 3, 0.0, -20.0, 8'h01);
  env.push(desc, occ);
  occ.single_pre[0] = 3;
  env.publish();
  env.finish();
endtask
