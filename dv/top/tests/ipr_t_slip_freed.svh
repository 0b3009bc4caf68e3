localparam int FREED_STREAM = 1;

task automatic test_slip_freed();
  int unsigned desc[256];
  int unsigned value;
  ipr_tb_occ early;
  ipr_tb_occ after;
  int loss_sample;
  longint loss_cycle;
  longint slip_cycle;

  env.test_name = "slip_freed";
  env.watchdog_cycles = 1_200_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // C0 on stream 1 at symbol 0 of slot 1
  env.make_short(desc, FMT_C0, SCS_30K, 0, 1 << FREED_STREAM, 'hE01, SFN0, 0, 1, 0, 0, -1, 41, 2,
                 64);
  env.add_ue(desc, 0, 7, 0.0, -18.0, 1 << FREED_STREAM);
  env.push(desc, early);
  early.single_pre[0] = 7;
  env.publish();
  $display("occasion %0d arms %0d samples into slot 1", early.dindex,
           ipr_time_diff(early.arm, env.rx.slot_time(1)));

  // stream 1 loses three samples 6,000 samples before slot 2, so its first-of-slot
  // sample of slot 2 reaches the head three rounds early
  loss_sample = env.rx.slot_len(1) - 6000;
  loss_cycle = env.rx.slot_cycle[1] + 4 * longint'(loss_sample);
  slip_cycle = env.rx.slot_cycle[2] + 64 - 12;
  env.rx.inject(FREED_STREAM, env.rx.INJ_GAP, 1, loss_sample, 3);

  // the records of the occasion are written and acknowledged before the loss
  env.wait_until(loss_cycle - 1000);
  if (env.expect_occ.size() != 0 || env.last_b_cycle >= loss_cycle)
    env.fail($sformatf("testbench: occasion %0d not reported before the sample loss",
                       early.dindex));

  // the freed context serves an occasion of the realigned stream
  env.wait_until(slip_cycle + 4000);
  env.make_short(desc, FMT_C0, SCS_30K, 0, 1 << FREED_STREAM, 'hE02, SFN0, 1, 0, 4, 0, -1, 41, 2,
                 64);
  env.add_ue(desc, 0, 12, 0.0, -18.0, 1 << FREED_STREAM);
  env.push(desc, after);
  after.single_pre[0] = 12;
  env.publish();

  env.drain();
  env.check_counter(REG_CNT_ACCEPT, 2, "CNT_ACCEPT");
  env.check_counter(REG_CNT_RECORD, 2, "CNT_RECORD");
  env.rd(REG_CNT_SLIP, value);
  if (value < 1) env.fail("slip not counted");
  for (int s = 0; s < 8; s++) env.check_counter(REG_CNT_STREAM_ERR + 4 * s, 0, "CNT_STREAM_ERR");
  env.expect_reg(REG_INT_STATUS, 1 << INT_SLIP, 1 << INT_SLIP, "INT_STATUS.SLIP");
  env.report_end();
endtask
