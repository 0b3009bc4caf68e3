localparam int MANY_ALIAS0 = 40;

// two alias windows on every preamble p below last of its root
function automatic void add_alias_windows(inout int unsigned desc[256], input int first,
                                          input int last, input int ncs, input int length);
  for (int p = first; p < last; p++)
    void'(ipr_desc_set_preamble(desc, p, 0, (p - first) * ncs, ncs, 2, MANY_ALIAS0,
                                length - MANY_ALIAS0));
endfunction

task automatic test_many_windows();
  int unsigned desc[256];
  ipr_tb_occ occ;
  ipr_tb_occ all[$];

  env.test_name = "many_windows";
  env.watchdog_cycles = 2_000_000;
  env.bring_up(SFN0, 1, 6, 6);
  env.consumer_period = 600;
  ipr_gen_set_noise(-40.0);

  // a fast fabric and a small allowance, so that the bound itself is tested
  env.mem.aw_ready_pct = 100;
  env.mem.w_ready_pct = 100;
  env.mem.b_lat_max = 2;
  env.stage(REG_FABRIC_ALLOW, 64);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(100);

  // L 139, FDM 8, 8 streams, one root of 64 preambles, 192 windows a profile
  for (int nt = 0; nt < 3; nt++) begin
    env.make_short(desc, FMT_A1, SCS_30K, 3, 8'hFF, 'hA00 + nt, SFN0, 1, 1, 0, nt, 2, 37, 2, 64);
    add_alias_windows(desc, 0, 64, 2, 139);
    env.add_ue(desc, nt, 5 + 9 * nt, 0.0, -24.0, 8'hFF);
    env.push(desc, occ);
    occ.others_ok = 1;
    all.push_back(occ);
  end

  // 138 windows on root 0 and 18 on the last root
  for (int nt = 3; nt < 5; nt++) begin
    env.make_short(desc, FMT_A1, SCS_30K, 3, 8'hFF, 'hA00 + nt, SFN0, 1, 1, 0, nt, 2, 37, 3, 64);
    add_alias_windows(desc, 0, 46, 3, 139);
    env.add_ue(desc, nt, 50, 0.0, -24.0, 8'hFF);
    env.push(desc, occ);
    occ.others_ok = 1;
    all.push_back(occ);
  end

  // L 839, one root of 64 preambles with 192 windows, fewer than M/4
  env.make_occasion(desc, FMT_0, SCS_1K25, L_839, 0, 0, 8'hFF, 'hA08, SFN0, 2, 0, 0, 37, 13, 64);
  add_alias_windows(desc, 0, 64, 13, 839);
  env.add_ue(desc, 0, 20, 0.0, -24.0, 8'hFF);
  env.push(desc, occ);
  occ.others_ok = 1;
  all.push_back(occ);
  env.publish();
  env.drain();

  foreach (all[i])
    if (all[i].reason != R_ACCEPT)
      env.fail($sformatf("occasion %0d rejected with reason %0d", all[i].dindex, all[i].reason));
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  env.check_counter(REG_CNT_REJECT, 0, "CNT_REJECT");
  env.report_end();
endtask
