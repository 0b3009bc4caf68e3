localparam int LONG_TARGET = 73728;

task automatic test_latency_long();
  int unsigned desc[256];
  ipr_tb_occ occ;

  env.test_name = "latency_long";
  env.watchdog_cycles = 1_650_000;
  env.bring_up(SFN0, 1);
  ipr_gen_set_noise(-40.0);

  // format 0 in subframe 1, FDM 1, 8 streams, 8 roots
  if (ipr_desc_build(desc, FMT_0, SCS_1K25, L_839, 0, 0, 8'hFF, 'hF00) != 0)
    env.fail("testbench: format 0 cannot be built");
  void'(ipr_desc_set_time(desc, SFN0, 1, 0, 0, 0, -1));
  void'(ipr_desc_set_bin(desc, 0, -420));
  if (ipr_desc_set_preambles(desc, 129, 104, 64) != 8)
    env.fail("testbench: format 0 table does not use 8 roots");
  env.add_ue(desc, 0, 17, 0.0, -24.0, 8'hFF);
  env.push(desc, occ);
  occ.single_pre[0] = 17;
  env.publish();
  env.drain();

  if (occ.bound > LONG_TARGET)
    env.fail($sformatf("model bound %0d exceeds %0d", occ.bound, LONG_TARGET));
  if (env.worst_long > LONG_TARGET)
    env.fail($sformatf("latency %0d clocks exceeds %0d", env.worst_long, LONG_TARGET));
  env.report_end();
endtask
