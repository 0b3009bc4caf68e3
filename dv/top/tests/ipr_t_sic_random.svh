// random short occasions as in the random tests, each descriptor with its own K from 0 to 4
task automatic test_sic_random();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int after;
  int seed;
  int placed = 0;
  int by_k[K_MAX+1] = '{0, 0, 0, 0, 0};

  env.test_name = "sic_random";
  env.watchdog_cycles = 2_600_000;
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

  for (int slot = 0; slot < 4; slot++) begin
    repeat ($urandom_range(4, 2)) begin
      int fmt = random_formats[$urandom_range(8, 0)];
      int scs = $urandom_range(1, 0) ? SCS_30K : SCS_15K;
      int fdm_log2 = $urandom_range(3, 0);
      int smask = $urandom_range(255, 1);
      int ncs = random_shifts[$urandom_range(7, 0)];
      int npre = $urandom_range(64, 1);
      int k = $urandom_range(K_MAX, 0);
      int seq_per_sample = scs == SCS_30K ? 29 : 58;
      int lsym, t_sym, cp_ext, seq_start, last, arm;
      int nue;
      env.make_short(desc, fmt, scs, fdm_log2, smask, $urandom_range(65535, 0), 0, 0, 0, 0, 0,
                     -1, $urandom_range(138, 1), ncs, npre);
      env.set_k(desc, k);
      if (!random_place(desc, slot, after, fmt, scs)) continue;
      void'(ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm));
      after = last + support_of(desc) + $urandom_range(3000, 0);

      // more UEs than the random tests, so K meets several candidates
      nue = $urandom_range(6, 0);
      for (int u = 0; u < nue; u++) begin
        int fo = $urandom_range((1 << fdm_log2) - 1, 0);
        int pre = $urandom_range(npre - 1, 0);
        real delay = $urandom_range((ncs - 1) * seq_per_sample, 0);
        void'(ipr_gen_add_ue(desc, fo, pre, delay, -12.0 - $urandom_range(18, 0), 0.0,
                             $urandom_range(2, 1), smask));
      end
      env.push(desc, occ);
      by_k[k]++;
      placed++;
    end
    env.publish();
  end
  $display("sic_random: seed %0d, %0d occasions, by K %0d %0d %0d %0d %0d", seed, placed, by_k[0],
           by_k[1], by_k[2], by_k[3], by_k[4]);
  env.finish();
endtask
