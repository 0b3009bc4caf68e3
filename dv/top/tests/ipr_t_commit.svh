task automatic test_commit();
  int unsigned desc[256];
  int unsigned status;
  ipr_tb_occ early;
  ipr_tb_occ occ;
  longint s1;

  env.test_name = "commit";
  env.watchdog_cycles = 1_750_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // one occasion before the next strobe, two after it
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'h03, 'h300, SFN0, 0, 0, 4, 0, -1, 5, 2, 64);
  env.add_ue(desc, 0, 3, 0.0, -24.0, 8'h03);
  env.add_ue(desc, 1, 50, 0.0, -30.0, 8'h03);
  env.push(desc, early);
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'h03, 'h301, SFN0, 0, 1, 2, 0, -1, 5, 2, 64);
  env.add_ue(desc, 0, 3, 0.0, -24.0, 8'h03);
  env.add_ue(desc, 1, 50, 0.0, -30.0, 8'h03);
  env.push(desc, occ);
  env.make_short(desc, FMT_C0, SCS_30K, 1, 8'h03, 'h302, SFN0, 1, 0, 2, 0, -1, 5, 2, 64);
  env.add_ue(desc, 0, 9, 0.0, -24.0, 8'h03);
  env.push(desc, occ);
  env.publish();

  // new set staged and committed while the occasions are queued
  env.wait_until(env.rx.slot_cycle[0] + 120_000);
  env.stage(REG_ALPHA, 'h0480);
  env.stage(REG_BETA, 'h0600);
  env.stage(REG_TIMING_OFFSET, -8);
  env.stage(REG_LIMIT_SHORT, 30000);
  env.commit();
  env.expect_reg(REG_CTRL, 1 << CTRL_COMMIT, 1 << CTRL_COMMIT, "CTRL.COMMIT pending");
  env.expect_reg(REG_STATUS, 1 << ST_COMMIT_PENDING, 1 << ST_COMMIT_PENDING, "COMMIT_PENDING");

  // alpha and beta move at the next strobe, the rest waits for an empty block
  s1 = env.rx.slot_cycle[1];
  env.wait_until(s1 + 1000);
  env.expect_reg(REG_ACT_BASE + 0, 'h0480, 'hFFFF, "ACT_ALPHA");
  env.expect_reg(REG_ACT_BASE + 4, 'h0600, 'hFFFF, "ACT_BETA");
  env.expect_reg(REG_ACT_BASE + 16, 0, 'h3FFFF, "ACT_TIMING_OFFSET held");
  env.expect_reg(REG_STATUS, (1 << ST_COMMIT_PENDING) | (1 << ST_COMMIT_HELD),
                 (1 << ST_COMMIT_PENDING) | (1 << ST_COMMIT_HELD), "COMMIT_HELD");

  env.drain();
  while (env.held_pending) env.wait_cycles(1000);
  env.wait_until(env.held_cycle + 1000);
  env.expect_reg(REG_ACT_BASE + 16, 32'(-8) & 'h3FFFF, 'h3FFFF, "ACT_TIMING_OFFSET");
  env.expect_reg(REG_ACT_BASE + 8, 30000, 'hFFFFF, "ACT_LIMIT_SHORT");
  env.expect_reg(REG_STATUS, 0, (1 << ST_COMMIT_PENDING) | (1 << ST_COMMIT_HELD),
                 "COMMIT_PENDING cleared");

  // later occasion takes the new offset at admission
  begin
    int k = env.rx.slot_of_cycle(env.cycle) + 1;
    int sfn = env.rx.plan_sfn[k];
    int slot = env.rx.plan_slot[k];
    env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'h303, sfn, slot / 2, slot % 2, 4, 0, -1,
                   5, 2, 64);
  end
  env.add_ue(desc, 0, 20, 0.0, -20.0, 8'h01);
  env.submit(desc, occ);
  env.finish();
endtask
