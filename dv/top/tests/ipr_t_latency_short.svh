localparam int SHORT_TARGET = 24576;

task automatic test_latency_short();
  int unsigned desc[256];
  ipr_tb_occ occ;
  ipr_tb_occ all[$];

  env.test_name = "latency_short";
  env.watchdog_cycles = 1_250_000;
  env.bring_up(SFN0, 1, 6, 6);
  env.consumer_period = 600;
  ipr_gen_set_noise(-40.0);

  // back-to-back two-symbol occasions over subframe 1, FDM 8, 8 streams, 4 roots
  for (int nslot = 0; nslot < 2; nslot++) begin
    for (int nt = 0; nt < 7; nt++) begin
      env.make_short(desc, FMT_A1, SCS_30K, 3, 8'hFF, 'hE00 + 7 * nslot + nt, SFN0, 1, nslot, 0,
                     nt, 2, 37, 8, 64);
      env.add_ue(desc, nt, 9 * nt + nslot, 0.0, -24.0, 8'hFF);
      env.add_ue(desc, 7 - nt, 5 * nt + 1, 0.0, -24.0, 8'hFF);
      env.push(desc, occ);
      all.push_back(occ);
    end
  end
  env.publish();
  env.drain();

  foreach (all[i])
    if (all[i].bound > SHORT_TARGET)
      env.fail($sformatf("model bound %0d of occasion %0d exceeds %0d", all[i].bound,
                         all[i].dindex, SHORT_TARGET));
  if (env.worst_short > SHORT_TARGET)
    env.fail($sformatf("worst latency %0d clocks exceeds %0d", env.worst_short, SHORT_TARGET));
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  env.check_counter(REG_CNT_REJECT, 0, "CNT_REJECT");
  env.report_end();
endtask
