localparam int SFN_JUMP_FRAME = 500;
localparam int SFN_JUMP_SLOT = 4;

task automatic sfn_jump_occasion(int sfn, int slot, int l0, int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_A1, SCS_30K, 1, 8'h81, cookie, sfn, slot / 2, slot % 2, l0, 0, -1,
                 61, 2, 64);
  env.add_ue(desc, 1, cookie % 64, 0.0, -18.0, 8'h81);
  env.push(desc, occ);
endtask

task automatic test_sfn_jump();
  ipr_tb_occ occ;

  env.test_name = "sfn_jump";
  env.watchdog_cycles = 1_650_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // one occasion before the jump, three queued behind it
  sfn_jump_occasion(SFN0, 1, 2, 'hD01, occ);
  occ.single_pre[1] = 'hD01 % 64;
  sfn_jump_occasion(SFN0, 2, 2, 'hD02, occ);
  sfn_jump_occasion(SFN0, 2, 8, 'hD03, occ);
  sfn_jump_occasion(SFN0, 3, 2, 'hD04, occ);
  env.publish();

  // strobe 2 announces another frame and slot at the right period
  env.wait_until(env.rx.slot_cycle[1] + 100_000);
  env.jump_labels(2, SFN_JUMP_FRAME, SFN_JUMP_SLOT);
  env.wait_until(env.rx.slot_cycle[2] + 2000);

  // occasions in the new time
  sfn_jump_occasion(SFN_JUMP_FRAME, SFN_JUMP_SLOT + 1, 2, 'hD05, occ);
  occ.single_pre[1] = 'hD05 % 64;
  sfn_jump_occasion(SFN_JUMP_FRAME, SFN_JUMP_SLOT + 1, 8, 'hD06, occ);
  occ.single_pre[1] = 'hD06 % 64;
  env.publish();
  env.drain();

  env.check_counter(REG_CNT_TIMEJUMP, 1, "CNT_TIMEJUMP");
  env.check_counter(REG_CNT_STROBE_ERR, 0, "CNT_STROBE_ERR");
  env.expect_reg(REG_INT_STATUS, 1 << INT_TIMEJUMP, 1 << INT_TIMEJUMP, "INT_STATUS.TIMEJUMP");
  env.report_end();
endtask
