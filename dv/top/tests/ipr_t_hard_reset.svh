task automatic hard_reset_traffic(int slot, int first_nt, int count, int cookie);
  int unsigned desc[256];
  ipr_tb_occ occ;
  int sfn = env.rx.plan_sfn[slot];
  int num = env.rx.plan_slot[slot];
  for (int i = 0; i < count; i++) begin
    env.make_short(desc, FMT_A1, SCS_30K, 2, 8'h11, cookie + i, sfn, num / 2, num % 2, 0,
                   first_nt + i, 2, 3, 2, 64);
    env.add_ue(desc, i % 4, 7 + i, 0.0, -20.0, 8'h11);
    env.push(desc, occ);
    occ.single_pre[i%4] = 7 + i;
  end
  env.publish();
endtask

task automatic test_hard_reset();
  env.test_name = "hard_reset";
  env.watchdog_cycles = 1_650_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);
  hard_reset_traffic(0, 1, 6, 'h500);

  // reset while occasions run and records are being written
  env.wait_until(env.rx.slot_cycle[0] + 130_000);
  env.hard_reset();
  env.check_reset_values();
  env.program_rings();
  env.set_enable(1);
  env.consumer_on = 1;
  env.wait_lock();

  hard_reset_traffic(env.rx.slot_of_cycle(env.cycle) + 1, 0, 7, 'h600);
  env.finish();
endtask
