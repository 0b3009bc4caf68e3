localparam int HALVES_LIMIT = 200_000;

// back-to-back two-symbol occasions under a raised limit, so occasions queue behind the
// correlator and admission must hold a store half until its second search has read it
task automatic test_sic_store_halves();
  int unsigned desc[256];
  ipr_tb_occ occ;
  ipr_tb_occ all[$];
  int accepted = 0;
  int budget = 0;

  env.test_name = "sic_store_halves";
  env.watchdog_cycles = 1_600_000;
  env.bring_up(SFN0, 0, 6, 6);
  env.consumer_period = 600;
  ipr_gen_set_noise(-40.0);
  env.stage(REG_LIMIT_SHORT, HALVES_LIMIT);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(1000);
  env.wait_cycles(1000);

  // subframe 2, FDM 8, 8 streams, 4 roots, K = 4
  for (int nslot = 0; nslot < 2; nslot++) begin
    for (int nt = 0; nt < 7; nt++) begin
      env.make_short(desc, FMT_A1, SCS_30K, 3, 8'hFF, 'h5500 + 7 * nslot + nt, SFN0, 2,
                     nslot, 0, nt, 2, 37, 8, 64);
      if (ipr_desc_field(desc, "NROOT") != 4)
        env.fail("testbench: preamble table does not use 4 roots");
      env.set_k(desc, 4);
      for (int f = 0; f < 8; f++) env.add_ue(desc, f, (9 * nt + 5 * f + nslot) % 64, 0.0,
                                              -24.0, 8'hFF);
      env.push(desc, occ);
      all.push_back(occ);
      if (occ.reason == R_ACCEPT) accepted++;
      if (occ.reason == R_BUDGET) begin
        budget++;
        $display("sic_store_halves: occasion %0d BUDGET with model bound %0d under limit %0d",
                 occ.dindex, occ.bound, HALVES_LIMIT);
        if (occ.bound > HALVES_LIMIT)
          env.fail($sformatf("testbench: occasion %0d rejected by its bound, not by a store half",
                             occ.dindex));
      end
    end
  end
  env.publish();
  env.watchdog_cycles = all[all.size()-1].last_cycle + 600_000;
  env.drain(all[all.size()-1].last_cycle + 500_000 - env.cycle);

  if (budget == 0) env.fail("testbench: no occasion waits for a store half");
  env.check_counter(REG_CNT_ACCEPT, accepted, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, budget, "CNT_REJECT");
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  $display("MEASURE sic_store_halves %0d accepted, %0d BUDGET, worst record %0d clocks",
           accepted, budget, env.worst_short);
  env.report_end();
endtask
