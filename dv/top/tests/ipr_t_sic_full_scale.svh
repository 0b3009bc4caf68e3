// the full-scale sequence with K = 4, so the canceller works on clipped spectra
task automatic test_sic_full_scale();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int first_clips;
  int first_limits;

  full_scale_on = 1;
  env.test_name = "sic_full_scale";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);
  first_clips = ipr_gen_clip_count();
  first_limits = full_scale_limits;

  // peaks at full scale
  sic_full_scale_occasion(0, 4, 9, 7.0, -4.0, 'h5901, occ);
  env.expect_detection(occ, 0, 9, 7.0);

  // 10 dB over full scale, clipped hard
  sic_full_scale_occasion(0, 10, 20, 3.0, 10.0, 'h5902, occ);
  env.expect_detection(occ, 0, 20);
  occ.others_ok = 1;

  // normal level afterwards
  sic_full_scale_occasion(1, 4, 33, 11.0, -18.0, 'h5903, occ);
  env.expect_detection(occ, 0, 33, 11.0);
  env.publish();

  env.drain();
  $display("sic_full_scale: %0d values clipped by the generator, %0d samples of stream 0 at the limits",
           ipr_gen_clip_count() - first_clips, full_scale_limits - first_limits);
  if (ipr_gen_clip_count() - first_clips < 1000 || full_scale_limits - first_limits < 100)
    env.fail("testbench: the input was not driven into saturation");
  env.report_end();
endtask

task automatic sic_full_scale_occasion(int slot, int l0, int pre, real delay, real power,
                                       int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'hFF, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 61, 2, 64);
  env.set_k(desc, 4);
  env.add_ue(desc, 0, pre, delay, power, 8'hFF);
  env.push(desc, occ);
endtask
