localparam real ZONE_END = 17.0 * 4096.0 / 139.0;

// one root, eight preambles with zones of 17
task automatic zone_end_occasion(int slot, int l0, real delay, int cookie);
  int unsigned desc[256];
  ipr_tb_occ occ;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 92, 17, 8);
  env.add_ue(desc, 0, 2, delay, 20.0 * $log10(2000.0 / 32768.0), 8'h0F);
  env.push(desc, occ);
  occ.delay_tol = 2.0;
  env.expect_detection(occ, 0, 2, delay);
endtask

task automatic test_zone_end();
  env.test_name = "zone_end";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();

  // 5 LSB rms in I and in Q
  ipr_gen_set_noise(10.0 * $log10(2.0 * 25.0 / 1073741824.0));

  // 7.5 to 2.5 samples before the end of the zone of preamble 2, outside the edge tolerance
  zone_end_occasion(0, 4, ZONE_END - 7.5, 'hF01);
  zone_end_occasion(0, 8, ZONE_END - 6.0, 'hF02);
  zone_end_occasion(1, 2, ZONE_END - 4.0, 'hF03);
  zone_end_occasion(1, 8, ZONE_END - 2.5, 'hF04);
  env.publish();

  env.finish();
endtask
