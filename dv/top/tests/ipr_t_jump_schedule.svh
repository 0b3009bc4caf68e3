localparam int JUMP_STROBE = 4;
localparam int JUMP_FRAME = 600;
localparam int JUMP_SLOT = 10;

// L = 571 in the wide 30 kHz mode, FDM 4, 8 streams, 5 roots
function automatic void heavy_occasion(output int unsigned desc[256], input int sfn,
                                       input int slot, input int l0, input int cookie);
  env.make_occasion(desc, FMT_C0, SCS_30K, L_571, 1, 2, 8'hFF, cookie, sfn, slot / 2, slot % 2,
                    l0, 100, 43, 64);
endfunction

task automatic test_jump_schedule();
  int unsigned first_heavy[256];
  int unsigned second_heavy[256];
  int unsigned light[256];
  ipr_tb_occ occ;
  int lsym, t_sym, cp_ext, seq_start, last, arm, bound;
  int old_time;
  int new_time;
  int bound_kept;
  int bound_empty;
  int limit;

  env.test_name = "jump_schedule";
  env.watchdog_cycles = 2_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // one occasion that ends just before the jump and one right after it
  heavy_occasion(first_heavy, SFN0, JUMP_STROBE - 1, 12, 'h8001);
  heavy_occasion(second_heavy, JUMP_FRAME, JUMP_SLOT, 0, 'h8002);
  old_time = env.rx.slot_time(JUMP_STROBE);
  new_time = ipr_time(JUMP_FRAME, JUMP_SLOT * SLOT_SAMPLES);

  // the model alone gives the bound of the second with and without the first in its schedule
  ipr_model_reset();
  ipr_model_set_active(0, 'hFFFFF, LIMIT_LONG_RESET, FABRIC_RESET);
  void'(ipr_occasion_times(first_heavy, 0, lsym, t_sym, cp_ext, seq_start, last, arm));
  if (ipr_model_admit(first_heavy, 0, (arm - 20000) / FRAME_SAMPLES, (arm - 20000) % FRAME_SAMPLES, 1,
                      seq_start, last, arm, bound) != R_ACCEPT)
    env.fail("testbench: first occasion not accepted by the model");
  ipr_model_relabel(old_time, new_time);
  ipr_model_time_jump();
  bound_kept = ipr_model_bound(second_heavy);
  ipr_model_reset();
  bound_empty = ipr_model_bound(second_heavy);
  if (bound > bound_empty) bound_empty = bound;
  ipr_model_reset();
  ipr_model_set_active(env.act_offset, env.act_short, env.act_long, env.act_fabric);
  limit = (bound_kept + bound_empty) / 2;
  $display("jump_schedule: bound %0d with the schedule kept, %0d without, limit %0d", bound_kept,
           bound_empty, limit);
  if (bound_kept < bound_empty + 1000) env.fail("testbench: the schedule does not decide");

  // short limit between the two
  env.stage(REG_LIMIT_SHORT, limit);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(1000);

  env.add_ue(first_heavy, 2, 7, 20.0, -20.0, 8'hFF);
  env.push(first_heavy, occ);
  env.expect_detection(occ, 2, 7);
  env.publish();

  // strobe JUMP_STROBE announces another frame and slot on the period
  env.wait_until(env.rx.slot_cycle[JUMP_STROBE - 1] + 100_000);
  env.jump_labels(JUMP_STROBE, JUMP_FRAME, JUMP_SLOT);
  env.wait_until(env.rx.slot_cycle[JUMP_STROBE] + 400);

  env.push(second_heavy, occ);
  if (occ.reason != R_BUDGET)
    env.fail($sformatf("model gives %s second_heavy the jump, BUDGET expected", reason_name(occ.reason)));
  env.make_short(light, FMT_C0, SCS_30K, 0, 8'h01, 'h8003, JUMP_FRAME, (JUMP_SLOT + 1) / 2,
                 (JUMP_SLOT + 1) % 2, 2, 0, -1, 61, 2, 64);
  env.add_ue(light, 0, 40, 0.0, -18.0, 8'h01);
  env.push(light, occ);
  occ.single_pre[0] = 40;
  env.publish();
  env.drain();

  env.check_counter(REG_CNT_TIMEJUMP, 1, "CNT_TIMEJUMP");
  env.check_counter(REG_CNT_REJECT, 1, "CNT_REJECT");
  env.report_end();
endtask
