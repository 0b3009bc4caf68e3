localparam int FIRST_SLOT_PRE = 2;
localparam real FIRST_SLOT_DELAY = 3.5;

// C0 at l = 2 of slot k, one root of eight preambles, preamble 2 at 1,500 rms on stream 0
task automatic first_slot_occasion(int k, int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  int num = env.rx.plan_slot[k];
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, cookie, env.rx.plan_sfn[k], num / 2, num % 2, 2,
                 0, -1, 1, 17, 8);
  env.add_ue(desc, 0, FIRST_SLOT_PRE, FIRST_SLOT_DELAY, 20.0 * $log10(1500.0 / 32768.0), 8'h01);
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s", occ.dindex, reason_name(occ.reason)));
  occ.single_pre[0] = FIRST_SLOT_PRE;
  occ.single_delay[0] = FIRST_SLOT_DELAY;
  env.publish();
endtask

// lock, enable and the occasion in the slot announced at strobe k
task automatic first_slot_run(int k, int cookie);
  ipr_tb_occ occ;
  int unsigned status;
  env.wait_until(env.rx.slot_cycle[k] + 300);
  env.rd(REG_STATUS, status);
  if (!status[ST_LOCKED]) env.fail("counter not locked 300 clocks after the first strobe");
  env.set_enable(1);
  env.consumer_on = 1;
  env.wait_until(env.rx.slot_cycle[k] + 400);
  first_slot_occasion(k, cookie, occ);
endtask

task automatic first_slot_counters(int accepted);
  env.check_counter(REG_CNT_ACCEPT, accepted, "CNT_ACCEPT");
  env.check_counter(REG_CNT_RECORD, accepted, "CNT_RECORD");
  env.check_counter(REG_CNT_SLIP, 0, "CNT_SLIP");
  env.check_counter(REG_CNT_TIMEJUMP, 0, "CNT_TIMEJUMP");
  env.check_counter(REG_CNT_STROBE_ERR, 0, "CNT_STROBE_ERR");
  for (int s = 0; s < 8; s++)
    env.check_counter(REG_CNT_STREAM_ERR + 4 * s, 0, $sformatf("CNT_STREAM_ERR[%0d]", s));
  env.expect_reg(REG_INT_STATUS, 1 << INT_RECORD,
                 (1 << INT_RECORD) | (1 << INT_STREAM_ERR) | (1 << INT_SLIP) | (1 << INT_TIMEJUMP),
                 "INT_STATUS");
endtask

// strobe of slot 0 at S with no strobe before it since rst_n, every stream with sample n at
// S + 4n + shift, starting lead samples before S
task automatic test_first_slot(int lead, int shift);
  longint first;
  int unsigned status;

  env.test_name = $sformatf("first_slot_lead%0d_shift%0d", lead, shift);
  env.watchdog_cycles = 400_000;
  ipr_gen_reset(7);
  ipr_gen_set_noise(-45.0);
  env.mirror_reset();
  env.forget_outstanding();
  env.apply_reset(16);
  env.check_reset_values();
  env.program_rings();
  env.stage(REG_BETA, 'h0B00);
  env.commit();

  env.rx.jitter_max = 0;
  first = env.cycle + 4 * lead + 1000;
  env.rx.start_cold(first, SFN0, 0, lead, shift);
  env.wait_until(first - 200);
  env.rd(REG_STATUS, status);
  if (status[ST_LOCKED]) env.fail("counter locked before the first strobe");

  first_slot_run(0, 'h5A0);
  env.expect_reg(REG_STATUS, 0, 1 << ST_COMMIT_PENDING, "COMMIT_PENDING in the first slot");
  env.expect_reg(REG_ACT_BASE + 4, 'h0B00, 'hFFFF, "ACT_BETA in the first slot");
  env.drain();
  first_slot_counters(1);
  env.report_end();
endtask

// the slot of the first strobe after the release of a soft reset, with the streams running on
task automatic test_first_slot_soft_reset();
  ipr_tb_occ occ;
  int unsigned status;
  int k;

  env.test_name = "first_slot_soft_reset";
  env.watchdog_cycles = 1_100_000;
  env.bring_up();
  ipr_gen_set_noise(-45.0);
  first_slot_occasion(0, 'h5B0, occ);
  env.drain();

  env.wait_until(env.rx.slot_cycle[1] + 20_000);
  env.soft_reset();
  k = env.rx.slot_of_cycle(env.cycle) + 1;
  if (env.rx.slot_cycle[k] - env.cycle < 20_000)
    env.fail("testbench: soft reset released too close to a strobe");
  env.rd(REG_STATUS, status);
  if (status[ST_LOCKED]) env.fail("counter locked after the release of the soft reset");

  first_slot_run(k, 'h5B1);
  env.drain();
  first_slot_counters(2);
  env.report_end();
endtask
