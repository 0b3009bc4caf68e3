// a gap on stream 3 inside an occasion with K = 4, a clean occasion without stream 3 beside it
// and a clean occasion after realignment
task automatic test_sic_stream_gap();
  int unsigned desc[256];
  ipr_tb_occ hit;
  ipr_tb_occ other;
  ipr_tb_occ after;
  int n0;
  int slot_start;
  int next_start;
  int unsigned value;

  env.test_name = "sic_stream_gap";
  env.watchdog_cycles = 1_350_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  stream_occasion_k(1, 2, 8'h09, 'h5801, 4, hit);
  stream_occasion_k(1, 6, 8'h01, 'h5802, 4, other);
  stream_occasion_k(2, 4, 8'h09, 'h5803, 4, after);
  env.publish();

  slot_start = env.rx.slot_time(1);
  next_start = env.rx.slot_time(2);
  n0 = ipr_time_diff(hit.seq_start, slot_start) + 1500;
  env.rx.inject(DAMAGED_STREAM, env.rx.INJ_GAP, 1, n0, 24);
  env.add_damage(1 << DAMAGED_STREAM, slot_start + n0 - 64, next_start + 64);

  env.drain();
  env.rd(REG_CNT_STREAM_ERR + 4 * DAMAGED_STREAM, value);
  if (value != 1) env.fail($sformatf("CNT_STREAM_ERR[%0d] is %0d after one gap", DAMAGED_STREAM,
                                     value));
  env.report_end();
endtask

task automatic stream_occasion_k(int slot, int l0, int mask, int cookie, int k,
                                 output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 0, mask, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1, 41,
                 2, 64);
  env.set_k(desc, k);
  env.add_ue(desc, 0, cookie % 64, 0.0, -18.0, mask);
  env.add_ue(desc, 0, (cookie + 20) % 64, 0.0, -26.0, mask);
  env.push(desc, occ);
  env.expect_detection(occ, 0, cookie % 64, 0.0);
  env.expect_detection(occ, 0, (cookie + 20) % 64, 0.0);
endtask
