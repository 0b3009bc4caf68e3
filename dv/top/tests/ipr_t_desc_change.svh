// consecutive C0 occasions, each with its own FDM, streams, roots and N_cs
task automatic test_desc_change();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int fdm_log2[7] = '{0, 3, 1, 2, 0, 3, 1};
  int smask[7] = '{8'h01, 8'hF0, 8'h0F, 8'hAA, 8'hFF, 8'h55, 8'h81};
  int root[7] = '{1, 70, 100, 7, 138, 33, 55};
  int ncs[7] = '{2, 13, 0, 23, 69, 139, 6};
  int npre[7] = '{64, 20, 4, 12, 2, 2, 40};
  int pre[7] = '{63, 17, 3, 11, 1, 1, 22};

  env.test_name = "desc_change";
  env.watchdog_cycles = 1_300_000;
  env.bring_up(SFN0, 1);
  ipr_gen_set_noise(-42.0);

  for (int nt = 0; nt < 7; nt++) begin
    int fo = nt % (1 << fdm_log2[nt]);
    real delay = 10.0 * (nt + 1);
    env.make_short(desc, FMT_C0, SCS_30K, fdm_log2[nt], smask[nt], 'h6000 + nt, SFN0, 1, 0, 0,
                   nt, 2, root[nt], ncs[nt], npre[nt]);
    env.add_ue(desc, fo, pre[nt], delay, -18.0, smask[nt]);
    env.push(desc, occ);
    env.expect_detection(occ, fo, pre[nt], delay);
  end
  env.publish();

  env.finish();
endtask
