// next occasion at the first symbol whose arm point passes the order check against the previous
task automatic size_change_follow(input int unsigned desc[256], input int after, input int pre,
                                  input int forward_size, inout int previous_size,
                                  inout ipr_tb_occ previous, output ipr_tb_occ occ);
  int unsigned placed[256] = desc;
  if (!modes_place(placed, after, 0))
    env.fail($sformatf("testbench: no room for the %0d-point occasion", forward_size));
  env.add_ue(placed, 0, pre, 10.0, -18.0, ipr_desc_field(placed, "SMASK"));
  env.push(placed, occ);
  occ.single_pre[0] = pre;
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s, bound %0d", occ.dindex,
                       reason_name(occ.reason), ipr_model_bound(placed)));
  if (previous != null)
    $display("size_change: d%0d N %0d after %0d, arm %0d past ORDER, E %0d after, bound %0d",
             occ.dindex, forward_size, previous_size,
             ipr_time_diff(occ.arm, previous.last + support_of(previous.desc) + 1),
             4 * ipr_time_diff(occ.last, previous.last), occ.bound);
  previous = occ;
  previous_size = forward_size;
endtask

task automatic test_size_change();
  int unsigned c2_8192[256];
  int unsigned wide_8192[256];
  int unsigned long_8192[256];
  int unsigned short_2048[256];
  int unsigned wide_4096[256];
  ipr_tb_occ previous;
  ipr_tb_occ occ;
  int previous_size = 0;
  longint end_cycle;

  env.test_name = "size_change";
  env.watchdog_cycles = 6_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // C2 at 15 kHz wide over 8 streams has a bound of about 25,600, over the default short limit
  env.stage(REG_LIMIT_SHORT, 32768);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(1000);

  // C2 and C0 at 15 kHz wide (8192), format 0 (8192), C0 at 30 kHz (2048) and wide (4096)
  env.make_occasion(c2_8192, FMT_C2, SCS_15K, L_1151, 1, 0, 8'hFF, 'h9005, SFN0, 0, 0, 0, 101, 17,
                    64);
  env.make_occasion(wide_8192, FMT_C0, SCS_15K, L_1151, 1, 0, 8'h3F, 'h9001, SFN0, 0, 0, 0, 101,
                    17, 64);
  env.make_occasion(long_8192, FMT_0, SCS_1K25, L_839, 0, 0, 8'hFF, 'h9002, SFN0, 0, 0, 0, 129,
                    13, 64);
  env.make_occasion(short_2048, FMT_C0, SCS_30K, L_139, 0, 1, 8'hFF, 'h9003, SFN0, 0, 0, 0, 37,
                    2, 64);
  env.make_occasion(wide_4096, FMT_C0, SCS_30K, L_571, 1, 0, 8'hFF, 'h9004, SFN0, 0, 0, 0, 211,
                    8, 64);

  // the pair closest to the drain, then 8192 and 2048 twice, each as early as ORDER allows
  size_change_follow(c2_8192, env.rx.time_of_cycle(env.cycle) + 2500, 9, 8192, previous_size,
                     previous, occ);
  size_change_follow(short_2048, occ.last + support_of(occ.desc), 3, 2048, previous_size,
                     previous, occ);
  size_change_follow(wide_8192, occ.last + support_of(occ.desc), 5, 8192, previous_size,
                     previous, occ);
  size_change_follow(short_2048, occ.last + support_of(occ.desc), 12, 2048, previous_size,
                     previous, occ);
  size_change_follow(short_2048, occ.last + support_of(occ.desc), 20, 2048, previous_size,
                     previous, occ);

  // format 0 then 2048
  size_change_follow(long_8192, occ.last + support_of(occ.desc), 30, 8192, previous_size,
                     previous, occ);
  size_change_follow(short_2048, occ.last + support_of(occ.desc), 41, 2048, previous_size,
                     previous, occ);

  // 8192 then 4096
  size_change_follow(wide_8192, occ.last + support_of(occ.desc), 50, 8192, previous_size,
                     previous, occ);
  size_change_follow(wide_4096, occ.last + support_of(occ.desc), 63, 4096, previous_size,
                     previous, occ);
  env.publish();

  end_cycle = occ.last_cycle;
  env.watchdog_cycles = end_cycle + 1_000_000;
  env.drain();
  env.check_counter(REG_CNT_ACCEPT, 9, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, 0, "CNT_REJECT");
  env.report_end();
endtask
