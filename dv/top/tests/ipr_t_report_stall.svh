task automatic test_report_stall();
  int unsigned desc[256];
  int unsigned drops;
  int unsigned status;
  ipr_tb_occ occ;
  ipr_tb_occ stalled[$];
  int dropped_occasions = 0;

  env.test_name = "report_stall";
  env.watchdog_cycles = 2_650_000;
  env.bring_up(SFN0, 0, 6, 4);
  ipr_gen_set_noise(-40.0);

  // twelve two-symbol occasions of eight records each over slots 0 and 1
  for (int i = 0; i < 12; i++) begin
    int nslot = i / 6;
    int nt = 1 + i % 6;
    env.make_short(desc, FMT_A1, SCS_30K, 3, 8'h0F, 'h400 + i, SFN0, 0, nslot, 0, nt, 2, 7, 2,
                   64);
    env.add_ue(desc, i % 8, i, 0.0, -20.0, 8'h0F);
    env.push(desc, occ);
    occ.drop_ok = 1;
    occ.no_bound = 1;
    stalled.push_back(occ);
  end
  env.publish();

  // software stops consuming for the whole burst of occasions
  env.consumer_on = 0;
  env.wait_until(env.rx.slot_cycle[2] + 60_000);
  env.rd(REG_STATUS, status);
  if (!status[ST_RPT_WAIT]) env.fail("RPT_WAIT not set with a full report ring");
  env.consumer_on = 1;

  // normal service after the stall
  for (int i = 0; i < 14; i++) begin
    env.make_short(desc, FMT_A1, SCS_30K, 0, 8'h01, 'h500 + i, SFN0, 2, i / 7, 0, i % 7, 2, 7, 2,
                   64);
    env.add_ue(desc, 0, 30, 0.0, -20.0, 8'h01);
    env.push(desc, occ);
    occ.single_pre[0] = 30;
  end
  env.publish();
  env.drain();

  foreach (stalled[i]) if (stalled[i].dropped_seen != 0) dropped_occasions++;
  env.rd(REG_CNT_DROP, drops);
  if (dropped_occasions == 0) env.fail("no occasion was dropped during the stall");
  if (drops != dropped_occasions)
    env.fail($sformatf("CNT_DROP %0d, %0d occasions reported DROPPED", drops,
                       dropped_occasions));
  env.expect_reg(REG_INT_STATUS, 1 << INT_DROP, 1 << INT_DROP, "INT_STATUS.DROP");

  // held fields apply only when every context is free
  env.stage(REG_FABRIC_ALLOW, 4000);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(1000);
  env.wait_until(env.held_cycle + 1000);
  env.expect_reg(REG_ACT_BASE + 20, 4000, 'hFFFF, "ACT_FABRIC_ALLOW");
  env.expect_reg(REG_STATUS, 0, 1 << ST_COMMIT_PENDING, "COMMIT_PENDING cleared");
  env.report_end();
endtask
