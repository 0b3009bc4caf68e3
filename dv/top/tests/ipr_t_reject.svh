task automatic reject_base(output int unsigned desc[256], input int slot, input int l0,
                           input int cookie);
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1, 19,
                 2, 64);
endtask

task automatic reject_submit_as(input int unsigned desc[256], input int reason, input int pre = -1);
  ipr_tb_occ occ;
  env.push(desc, occ);
  if (occ.reason != reason)
    env.fail($sformatf("descriptor %0d: model gives %s, the test built %s", occ.dindex,
                       reason_name(occ.reason), reason_name(reason)));
  if (pre >= 0) begin
    env.add_ue(desc, 0, pre, 0.0, -20.0, 8'h01);
    occ.single_pre[0] = pre;
  end
endtask

task automatic test_reject();
  int unsigned desc[256];
  int accepted = 0;
  int rejected = 0;
  int extra_records = 0;

  env.test_name = "reject";
  env.watchdog_cycles = 1_550_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  reject_base(desc, 0, 6, 'hB00);
  reject_submit_as(desc, R_ACCEPT, 4);

  // field checks
  reject_base(desc, 0, 8, 'hB01);
  desc[0][11:8] = 0;
  reject_submit_as(desc, R_INVALID);
  reject_base(desc, 0, 8, 'hB02);
  desc[0][23:16] = 0;
  reject_submit_as(desc, R_INVALID);
  env.make_short(desc, FMT_C0, SCS_15K, 0, 8'h01, 'hB03, SFN0, 1, 0, 2, 0, -1, 19, 2, 64);
  desc[2][14] = 1;
  reject_submit_as(desc, R_INVALID);
  reject_base(desc, 0, 8, 'hB04);
  void'(ipr_desc_set_root(desc, 0, 0));
  reject_submit_as(desc, R_INVALID);
  reject_base(desc, 0, 8, 'hB05);
  void'(ipr_desc_set_preamble(desc, 1, 0, 139, 2, 0, 0, 0));
  reject_submit_as(desc, R_INVALID);
  reject_base(desc, 0, 8, 'hB06);
  desc[0][1:0] = SCS_1K25;
  reject_submit_as(desc, R_INVALID);
  reject_base(desc, 0, 8, 'hB07);
  desc[2][19:16] = 14;
  reject_submit_as(desc, R_INVALID);

  // frequency occasions sharing a bin, also ahead of the region check
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'h01, 'hB0E, SFN0, 0, 0, 8, 0, -1, 19, 2, 64);
  void'(ipr_desc_set_bin(desc, 1, -1));
  reject_submit_as(desc, R_INVALID);
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'h01, 'hB0F, SFN0, 0, 0, 8, 0, -1, 19, 2, 64);
  void'(ipr_desc_set_bin(desc, 0, 2000));
  void'(ipr_desc_set_bin(desc, 1, 2050));
  reject_submit_as(desc, R_INVALID);
  rejected += 9;
  // the two descriptors above have two frequency occasions each
  extra_records += 2;

  // region, order
  reject_base(desc, 0, 8, 'hB08);
  void'(ipr_desc_set_bin(desc, 0, 800));
  reject_submit_as(desc, R_REGION);
  reject_base(desc, 1, 4, 'hB09);
  reject_submit_as(desc, R_ACCEPT, 9);
  reject_base(desc, 1, 3, 'hB0A);
  reject_submit_as(desc, R_ORDER);
  env.publish();
  accepted += 2;
  rejected += 2;

  // late
  env.wait_until(env.rx.slot_cycle[0] + 80_000);
  reject_base(desc, 0, 0, 'hB0B);
  reject_submit_as(desc, R_LATE);
  reject_base(desc, 1, 10, 'hB0C);
  reject_submit_as(desc, R_ACCEPT, 33);
  env.publish();
  accepted += 1;
  rejected += 1;
  env.drain();

  // budget, with a short limit below the bound
  env.stage(REG_LIMIT_SHORT, 2000);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(1000);
  env.wait_until(env.held_cycle + 1000);
  begin
    int k = env.rx.slot_of_cycle(env.cycle) + 1;
    reject_base(desc, env.rx.plan_slot[k], 2, 'hB0D);
    desc[2][9:0] = env.rx.plan_sfn[k];
  end
  reject_submit_as(desc, R_BUDGET);
  env.publish();
  rejected += 1;
  env.drain();

  env.check_counter(REG_CNT_ACCEPT, accepted, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, rejected, "CNT_REJECT");
  env.check_counter(REG_CNT_RECORD, accepted + rejected + extra_records, "CNT_RECORD");
  env.expect_reg(REG_INT_STATUS, 1 << INT_REJECT, 1 << INT_REJECT, "INT_STATUS.REJECT");
  env.report_end();
endtask
