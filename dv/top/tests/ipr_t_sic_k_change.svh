// consecutive C0 occasions whose K changes from one to the next, with and without cancellation
task automatic test_sic_k_change();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int k[7] = '{0, 4, 1, 0, 3, 0, 2};
  int fdm_log2[7] = '{0, 1, 1, 2, 0, 1, 2};
  int smask[7] = '{8'h0F, 8'hF0, 8'h0F, 8'hAA, 8'hFF, 8'h55, 8'h81};
  int root[7] = '{1, 70, 100, 7, 138, 33, 55};
  int ncs[7] = '{2, 13, 0, 23, 69, 139, 6};
  int npre[7] = '{64, 10, 4, 6, 2, 2, 20};

  env.test_name = "sic_k_change";
  env.watchdog_cycles = 1_300_000;
  env.bring_up(SFN0, 1);
  ipr_gen_set_noise(-42.0);

  for (int nt = 0; nt < 7; nt++) begin
    int fdm = 1 << fdm_log2[nt];
    env.make_short(desc, FMT_C0, SCS_30K, fdm_log2[nt], smask[nt], 'h5700 + nt, SFN0, 1, 0, 0,
                   nt, 2, root[nt], ncs[nt], npre[nt]);
    env.set_k(desc, k[nt]);

    // a high and a low preamble on every frequency occasion
    for (int f = 0; f < fdm; f++) begin
      int high = (3 * nt + f) % npre[nt];
      int low = (high + npre[nt] / 2) % npre[nt];
      env.add_ue(desc, f, high, 10.0 * (f + 1), -16.0, smask[nt]);
      if (low != high) env.add_ue(desc, f, low, 4.0, -30.0, smask[nt]);
    end
    env.push(desc, occ);
    if (occ.reason != R_ACCEPT)
      env.fail($sformatf("testbench: occasion %0d with K = %0d is %s", occ.dindex, k[nt],
                         reason_name(occ.reason)));
  end
  env.publish();

  env.finish();
endtask
