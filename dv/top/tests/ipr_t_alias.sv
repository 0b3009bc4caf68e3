module ipr_t_alias;
  import ipr_tb_pkg::*;

  localparam int L = 839;
  localparam int NCS = 26;

  ipr_tb_env env ();

  // root whose Doppler shift d_u lies between 100 and 300
  function automatic void pick_root(output int u, output int du);
    for (u = 50; u < L; u++) begin
      int q = 1;
      while ((q * u) % L != 1) q++;
      du = q < L / 2 ? q : L - q;
      if (du >= 100 && du <= 300) return;
    end
  endfunction

  // two preambles of one root with alias windows at +d_u and -d_u
  task automatic occasion(int fmt, int scs, int subframe, int cookie, output int unsigned desc[256]);
    int u;
    int du;
    pick_root(u, du);
    env.make_occasion(desc, fmt, scs, L_839, 0, 0, 8'h0F, cookie, SFN0, subframe, 0, 0, u, NCS, 2);
    void'(ipr_desc_set_preamble(desc, 0, 0, 0, NCS, 2, du, L - du));
    void'(ipr_desc_set_preamble(desc, 1, 0, 2 * NCS, NCS, 2, du, L - du));
    $display("alias: root %0d, d_u %0d", u, du);
  endtask

  task automatic run();
    int unsigned desc[256];
    ipr_tb_occ occ;
    real seq;

    env.test_name = "alias";
    env.watchdog_cycles = 1_600_000;
    env.bring_up(SFN0, 1);
    ipr_gen_set_noise(-40.0);

    // format 0, one UE a subcarrier off and one on frequency
    occasion(FMT_0, SCS_1K25, 1, 'h7001, desc);
    seq = 98304.0 / L;
    if (ipr_gen_add_ue(desc, 0, 0, 2.0 * seq, -24.0, 1250.0, 1, 8'h0F) < 0) env.fail("UE not added");
    if (ipr_gen_add_ue(desc, 0, 1, 5.0 * seq, -24.0, 0.0, 1, 8'h0F) < 0) env.fail("UE not added");
    env.push(desc, occ);
    env.expect_detection(occ, 0, 0);
    env.expect_detection(occ, 0, 1);

    // format 3, a subcarrier below
    occasion(FMT_3, SCS_5K, 2, 'h7002, desc);
    seq = 24576.0 / L;
    if (ipr_gen_add_ue(desc, 0, 1, 3.0 * seq, -24.0, -5000.0, 1, 8'h0F) < 0) env.fail("UE not added");
    env.push(desc, occ);
    env.expect_detection(occ, 0, 1);
    env.publish();

    env.finish();
  endtask

  initial run();
endmodule
