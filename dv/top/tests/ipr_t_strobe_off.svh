localparam int STROBE_EARLY = -6000;

task automatic strobe_off_occasion(int slot, int l0, int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h21, cookie, env.rx.plan_sfn[slot],
                 env.rx.plan_slot[slot] / 2, env.rx.plan_slot[slot] % 2, l0, 0, -1, 53, 2, 64);
  env.add_ue(desc, 0, cookie % 64, 0.0, -18.0, 8'h21);
  env.push(desc, occ);
endtask

task automatic test_strobe_off();
  ipr_tb_occ occ;
  int unsigned value;

  env.test_name = "strobe_off";
  env.watchdog_cycles = 1_700_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // done before the strobe, in flight at it, and two queued behind it
  strobe_off_occasion(0, 2, 'hF01, occ);
  occ.single_pre[0] = 'hF01 % 64;
  strobe_off_occasion(1, 13, 'hF02, occ);
  occ.no_bound = 1;
  strobe_off_occasion(2, 2, 'hF03, occ);
  strobe_off_occasion(3, 2, 'hF04, occ);
  env.publish();

  // strobe 2 comes 1,500 samples early
  env.wait_until(env.rx.slot_cycle[1] + 100_000);
  env.strobe_off(2, STROBE_EARLY);
  env.wait_until(env.rx.slot_cycle[2] + 400);

  // the first occasion after the strobe has no bound
  strobe_off_occasion(3, 6, 'hF05, occ);
  occ.single_pre[0] = 'hF05 % 64;
  occ.no_bound = 1;
  strobe_off_occasion(4, 2, 'hF06, occ);
  occ.single_pre[0] = 'hF06 % 64;
  env.publish();
  env.drain();

  env.check_counter(REG_CNT_STROBE_ERR, 1, "CNT_STROBE_ERR");
  env.rd(REG_CNT_TIMEJUMP, value);
  $display("strobe_off: CNT_TIMEJUMP %0d", value);
  env.rd(REG_INT_STATUS, value);
  $display("strobe_off: INT_STATUS %h", value);
  env.report_end();
endtask
