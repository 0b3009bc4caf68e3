int random_formats[9] = '{FMT_A1, FMT_A2, FMT_A3, FMT_B1, FMT_B2, FMT_B3, FMT_B4, FMT_C0, FMT_C2};
int random_shifts[8] = '{2, 4, 6, 8, 10, 12, 13, 15};

// first symbol of slot k or later whose arm point follows the previous occasion
function automatic bit random_place(ref int unsigned desc[256], input int k, input int after,
                                    input int fmt, input int scs);
  int lsym, t_sym, cp_ext, seq_start, last, arm;
  for (int slot = k; slot < k + 2; slot++) begin
    int num = env.rx.plan_slot[slot];
    int sfn = env.rx.plan_sfn[slot];
    int nslot = scs == SCS_30K ? num % 2 : 0;
    int first = scs == SCS_15K && num % 2 == 1 ? 7 : 0;
    for (int l0 = first; l0 < 14; l0++) begin
      void'(ipr_desc_set_time(desc, sfn, num / 2, nslot, l0, 0, -1));
      if (ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm) != 0) continue;
      if (ipr_time_diff(arm, after) > 64) return 1;
    end
  end
  return 0;
endfunction

task automatic test_random();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int after;
  int seed;
  int placed = 0;

  env.test_name = "random";
  env.watchdog_cycles = 2_300_000;
  seed = $urandom;
  env.bring_up();
  ipr_gen_reset(seed);
  ipr_gen_set_noise(-30.0 - $urandom_range(15, 0));
  env.mem.ar_ready_pct = $urandom_range(100, 20);
  env.mem.aw_ready_pct = $urandom_range(100, 20);
  env.mem.w_ready_pct = $urandom_range(100, 30);
  env.mem.r_gap_pct = $urandom_range(40, 0);
  env.mem.b_lat_max = $urandom_range(300, 2);
  env.rx.jitter_max = $urandom_range(24, 0);
  after = env.rx.time_of_cycle(env.cycle) + 2000;

  // random short occasions across slots 0 to 3
  for (int slot = 0; slot < 4; slot++) begin
    repeat ($urandom_range(4, 2)) begin
      int fmt = random_formats[$urandom_range(8, 0)];
      int scs = $urandom_range(1, 0) ? SCS_30K : SCS_15K;
      int fdm_log2 = $urandom_range(3, 0);
      int smask = $urandom_range(255, 1);
      int ncs = random_shifts[$urandom_range(7, 0)];
      int npre = $urandom_range(64, 1);
      int seq_per_sample = scs == SCS_30K ? 29 : 58;
      int lsym, t_sym, cp_ext, seq_start, last, arm;
      int nue;
      env.make_short(desc, fmt, scs, fdm_log2, smask, $urandom_range(65535, 0), 0, 0, 0, 0, 0,
                     -1, $urandom_range(138, 1), ncs, npre);
      if (!random_place(desc, slot, after, fmt, scs)) continue;
      void'(ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm));
      after = last + support_of(desc) + $urandom_range(3000, 0);
      nue = $urandom_range(3, 0);
      for (int u = 0; u < nue; u++) begin
        int fo = $urandom_range((1 << fdm_log2) - 1, 0);
        int pre = $urandom_range(npre - 1, 0);
        real delay = $urandom_range((ncs - 1) * seq_per_sample, 0);
        void'(ipr_gen_add_ue(desc, fo, pre, delay, -12.0 - $urandom_range(18, 0), 0.0,
                             $urandom_range(2, 1), smask));
      end
      env.push(desc, occ);
      placed++;
    end
    env.publish();
  end
  $display("random: seed %0d, %0d occasions", seed, placed);
  env.finish();
endtask
