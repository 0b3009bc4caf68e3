task automatic soft_reset_traffic(int slot, int first_nt, int count, int cookie);
  int unsigned desc[256];
  ipr_tb_occ occ;
  int sfn = env.rx.plan_sfn[slot];
  int num = env.rx.plan_slot[slot];
  for (int i = 0; i < count; i++) begin
    env.make_short(desc, FMT_A1, SCS_30K, 2, 8'h22, cookie + i, sfn, num / 2, num % 2, 0,
                   first_nt + i, 2, 3, 2, 64);
    env.add_ue(desc, i % 4, 7 + i, 0.0, -20.0, 8'h22);
    env.push(desc, occ);
    occ.single_pre[i%4] = 7 + i;
  end
  env.publish();
endtask

task automatic test_soft_reset();
  int unsigned records_before;
  int unsigned value;

  env.test_name = "soft_reset";
  env.watchdog_cycles = 1_650_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);
  env.stage(REG_BETA, 'h0900);
  soft_reset_traffic(0, 1, 6, 'h700);

  // soft reset while occasions run, with the memory still answering
  env.wait_until(env.rx.slot_cycle[0] + 130_000);
  env.mem.b_lat_max = 200;
  env.soft_reset();
  env.mem.b_lat_max = 40;

  // settings, enables and counters survive
  env.expect_reg(REG_BETA, 'h0900, 'hFFFF, "staged BETA after soft reset");
  env.expect_reg(REG_INT_ENABLE, 'hFF, 'hFF, "INT_ENABLE after soft reset");
  env.expect_reg(REG_DESC_SIZE, env.desc_log2, 'hF, "DESC_SIZE after soft reset");
  env.expect_reg(REG_RPT_SIZE, env.rpt_log2, 'hF, "RPT_SIZE after soft reset");
  env.rd(REG_CNT_RECORD, records_before);
  if (records_before != env.records_total)
    env.fail($sformatf("CNT_RECORD %0d after soft reset, %0d records written",
                       records_before, env.records_total));
  env.rd(REG_CNT_ACCEPT, value);
  if (value == 0) env.fail("CNT_ACCEPT cleared by the soft reset");

  env.set_enable(1);
  env.consumer_on = 1;
  env.wait_lock();
  soft_reset_traffic(env.rx.slot_of_cycle(env.cycle) + 1, 0, 7, 'h800);
  env.finish();
endtask
