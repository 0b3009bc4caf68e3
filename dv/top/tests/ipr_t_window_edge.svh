localparam real WINDOW_SEQ = 4096.0 / 139.0;
localparam real WINDOW_EDGE = 13.0 * WINDOW_SEQ;

// one root, ten preambles with windows of 13
task automatic window_edge_occasion(int slot, int l0, int pre, real delay, int cookie,
                                    output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 29, 13, 10);
  env.add_ue(desc, 0, pre, delay, -18.0, 8'h0F);
  env.push(desc, occ);
endtask

task automatic test_window_edge();
  ipr_tb_occ occ;

  env.test_name = "window_edge";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();
  ipr_gen_set_noise(-42.0);

  // preamble 3 a sequence sample inside its window
  window_edge_occasion(0, 4, 3, WINDOW_EDGE - WINDOW_SEQ, 'hE01, occ);
  env.expect_detection(occ, 0, 3, WINDOW_EDGE - WINDOW_SEQ);

  // more than two samples before the end, the peak stays
  window_edge_occasion(0, 8, 3, WINDOW_EDGE - 0.1 * WINDOW_SEQ, 'hE02, occ);
  env.expect_detection(occ, 0, 3, WINDOW_EDGE - 0.1 * WINDOW_SEQ);

  // within two samples of the end, the peak moves to preamble 2, whose window starts there
  window_edge_occasion(1, 2, 3, WINDOW_EDGE - 1.0, 'hE06, occ);
  env.expect_detection(occ, 0, 2, 0.0);

  // past the end, in preamble 2 from its start
  window_edge_occasion(1, 8, 3, WINDOW_EDGE + 0.5 * WINDOW_SEQ, 'hE03, occ);
  env.expect_detection(occ, 0, 2, 0.5 * WINDOW_SEQ);

  // no window starts where preamble 0 ends, so the peak stays
  window_edge_occasion(2, 2, 0, WINDOW_EDGE - 0.3 * WINDOW_SEQ, 'hE04, occ);
  env.expect_detection(occ, 0, 0, WINDOW_EDGE - 0.3 * WINDOW_SEQ);

  // closer to that end the highest bin is the end bin, which no window holds, and the window takes it
  window_edge_occasion(2, 8, 0, WINDOW_EDGE - 0.1 * WINDOW_SEQ, 'hE05, occ);
  occ.delay_tol = 2.0;
  env.expect_detection(occ, 0, 0, WINDOW_EDGE - 0.1 * WINDOW_SEQ);
  env.publish();

  env.finish();
endtask
