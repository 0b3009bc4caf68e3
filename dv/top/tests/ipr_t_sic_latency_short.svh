// back-to-back occasions of every short format at 30 kHz, L = 139, FDM 2, 8 streams, 4 roots,
// K = 4, five UEs on every frequency occasion, under the default limits and fabric allowance
task automatic test_sic_latency_short();
  int unsigned desc[256];
  ipr_tb_occ occ;
  ipr_tb_occ all[$];
  int fmts[7] = '{FMT_A1, FMT_A2, FMT_A3, FMT_B1, FMT_B4, FMT_C0, FMT_C2};
  int reference;
  int slot = 0;
  int worst_bound = 0;

  env.test_name = "sic_latency_short";
  env.watchdog_cycles = 1_000_000;
  env.bring_up(SFN0, 0, 6, 6);
  env.consumer_period = 600;
  ipr_gen_set_noise(-40.0);
  reference = env.rx.time_of_cycle(env.cycle) + 4000;

  for (int n = 0; n < 14; n++) begin
    env.make_short(desc, fmts[n%7], SCS_30K, 1, 'hFF, 'h5C00 + n, SFN0, 0, 0, 0, 0, -1,
                   $urandom_range(138, 1), 8, 64);
    if (ipr_desc_field(desc, "NROOT") != 4)
      env.fail("testbench: preamble table does not use 4 roots");
    env.set_k(desc, 4);
    while (!place_tight(desc, slot, reference, SCS_30K)) slot++;
    reference = order_reference(desc);
    slot = env.rx.slot_of_time(reference, 62);
    for (int f = 0; f < 2; f++)
      for (int u = 0; u < 5; u++)
        env.add_ue(desc, f, (13 * u + 7 * f + n) % 64, 29.0 * u, -20.0 - 2.0 * u, 'hFF);
    env.push(desc, occ);
    all.push_back(occ);
  end
  env.publish();
  env.watchdog_cycles = all[all.size()-1].last_cycle + 400_000;
  env.drain(all[all.size()-1].last_cycle + 300_000 - env.cycle);

  foreach (all[i]) begin
    if (all[i].bound > worst_bound) worst_bound = all[i].bound;
    if (all[i].reason != R_ACCEPT)
      env.fail($sformatf("occasion %0d: %s, model bound %0d", all[i].dindex,
                         reason_name(all[i].reason), all[i].bound));
    if (all[i].bound > SHORT_TARGET)
      env.fail($sformatf("occasion %0d: model bound %0d exceeds %0d", all[i].dindex,
                         all[i].bound, SHORT_TARGET));
  end
  if (env.worst_short > SHORT_TARGET)
    env.fail($sformatf("worst record time %0d clocks exceeds %0d", env.worst_short,
                       SHORT_TARGET));
  env.check_counter(REG_CNT_ACCEPT, all.size(), "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, 0, "CNT_REJECT");
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  $display("MEASURE sic_latency_short worst record %0d clocks, model bound %0d clocks, target %0d",
           env.worst_short, worst_bound, SHORT_TARGET);
  env.report_end();
endtask
