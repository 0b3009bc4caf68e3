localparam int SLIP_STREAM = 1;
localparam int SLIP_LEAD = 6000;
localparam real SLIP_DELAY = 5.0;

// C0 at L = 139, one root of four preambles with N_cs = 34, one UE on the streams of mask
task automatic slot_slip_occasion(int k, int l0, int mask, int preamble, int cookie);
  int unsigned desc[256];
  ipr_tb_occ occ;
  int num = env.rx.plan_slot[k];
  env.make_short(desc, FMT_C0, SCS_30K, 0, mask, cookie, env.rx.plan_sfn[k], num / 2, num % 2, l0,
                 0, -1, 5, 34, 4);
  env.add_ue(desc, 0, preamble, SLIP_DELAY, -18.0, mask);
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s", occ.dindex, reason_name(occ.reason)));
  occ.single_pre[0] = preamble;
  occ.single_delay[0] = SLIP_DELAY;
endtask

// stream 1 gains (rounds above zero) or loses samples 6,000 samples before slot 2, so its
// first-of-slot sample of slot 2 comes that many rounds late or early
task automatic test_slot_slip(int rounds);
  int count = rounds < 0 ? -rounds : rounds;

  env.test_name = rounds > 0 ? "slip_late" : "slip_early";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  slot_slip_occasion(2, 0, 8'h02, 1, 'h5C0);
  slot_slip_occasion(2, 2, 8'h03, 2, 'h5C1);
  env.publish();

  env.rx.inject(SLIP_STREAM, rounds > 0 ? env.rx.INJ_OVERFLOW : env.rx.INJ_GAP, 1,
                SLOT_SAMPLES - SLIP_LEAD, count);
  env.slip_damage(1 << SLIP_STREAM, 2, rounds);

  env.drain();
  env.check_counter(REG_CNT_ACCEPT, 2, "CNT_ACCEPT");
  env.check_counter(REG_CNT_RECORD, 2, "CNT_RECORD");
  env.check_counter(REG_CNT_SLIP, 1, "CNT_SLIP");
  env.check_counter(REG_CNT_TIMEJUMP, 0, "CNT_TIMEJUMP");
  env.check_counter(REG_CNT_STROBE_ERR, 0, "CNT_STROBE_ERR");
  for (int s = 0; s < 8; s++)
    env.check_counter(REG_CNT_STREAM_ERR + 4 * s, 0, $sformatf("CNT_STREAM_ERR[%0d]", s));
  env.expect_reg(REG_INT_STATUS, (1 << INT_RECORD) | (1 << INT_SLIP),
                 (1 << INT_RECORD) | (1 << INT_STREAM_ERR) | (1 << INT_SLIP) | (1 << INT_TIMEJUMP),
                 "INT_STATUS");
  env.report_end();
endtask
