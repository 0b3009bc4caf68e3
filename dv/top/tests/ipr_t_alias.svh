localparam int ALIAS_LENGTH = 839;
localparam int ALIAS_NCS = 26;

// root whose Doppler shift d_u lies between 100 and 300
function automatic void pick_root(output int u, output int du);
  for (u = 50; u < ALIAS_LENGTH; u++) begin
    int q = 1;
    while ((q * u) % ALIAS_LENGTH != 1) q++;
    du = q < ALIAS_LENGTH / 2 ? q : ALIAS_LENGTH - q;
    if (du >= 100 && du <= 300) return;
  end
endfunction

// two preambles of one root with alias windows at +d_u and -d_u
task automatic alias_occasion(int fmt, int scs, int subframe, int cookie, output int unsigned desc[256]);
  int u;
  int du;
  pick_root(u, du);
  env.make_occasion(desc, fmt, scs, L_839, 0, 0, 8'h0F, cookie, SFN0, subframe, 0, 0, u, ALIAS_NCS, 2);
  void'(ipr_desc_set_preamble(desc, 0, 0, 0, ALIAS_NCS, 2, du, ALIAS_LENGTH - du));
  void'(ipr_desc_set_preamble(desc, 1, 0, 2 * ALIAS_NCS, ALIAS_NCS, 2, du, ALIAS_LENGTH - du));
  $display("alias: root %0d, d_u %0d", u, du);
endtask

task automatic test_alias();
  int unsigned desc[256];
  ipr_tb_occ occ;
  real seq;

  env.test_name = "alias";
  env.watchdog_cycles = 1_600_000;
  env.bring_up(SFN0, 1);
  ipr_gen_set_noise(-40.0);

  // format 0, one UE a subcarrier off and one on frequency
  alias_occasion(FMT_0, SCS_1K25, 1, 'h7001, desc);
  seq = 98304.0 / ALIAS_LENGTH;
  if (ipr_gen_add_ue(desc, 0, 0, 2.0 * seq, -24.0, 1250.0, 1, 8'h0F) < 0) env.fail("UE not added");
  if (ipr_gen_add_ue(desc, 0, 1, 5.0 * seq, -24.0, 0.0, 1, 8'h0F) < 0) env.fail("UE not added");
  env.push(desc, occ);
  env.expect_detection(occ, 0, 0);
  env.expect_detection(occ, 0, 1);

  // format 3, a subcarrier below
  alias_occasion(FMT_3, SCS_5K, 2, 'h7002, desc);
  seq = 24576.0 / ALIAS_LENGTH;
  if (ipr_gen_add_ue(desc, 0, 1, 3.0 * seq, -24.0, -5000.0, 1, 8'h0F) < 0) env.fail("UE not added");
  env.push(desc, occ);
  env.expect_detection(occ, 0, 1);
  env.publish();

  env.finish();
endtask
