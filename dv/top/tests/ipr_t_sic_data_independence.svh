// descriptors with K = 1 to 4, whose first search finds nothing on noise and more candidates
// than K on strong preambles
task automatic test_sic_data_independence();
  int fmt[6] = '{FMT_C0, FMT_A1, FMT_0, FMT_A2, FMT_B4, FMT_C2};
  int scs[6] = '{SCS_30K, SCS_30K, SCS_1K25, SCS_15K, SCS_30K, SCS_30K};
  int lcode[6] = '{L_139, L_139, L_839, L_139, L_139, L_571};
  int wide[6] = '{0, 0, 0, 0, 0, 1};
  int fdm_log2[6] = '{1, 2, 0, 1, 0, 0};
  int smask[6] = '{'hFF, 'h0F, 'h33, 'hF0, 'hFF, 'h3C};
  int root[6] = '{37, 11, 129, 70, 23, 100};
  int ncs[6] = '{8, 13, 13, 8, 8, 8};
  int npre[6] = '{16, 8, 64, 12, 12, 64};
  int k[6] = '{4, 1, 3, 2, 4, 2};
  di_desc_t seq[$];

  for (int n = 0; n < 6; n++) begin
    seq.push_back('{fmt[n], scs[n], lcode[n], wide[n], fdm_log2[n], smask[n], root[n], ncs[n],
                    npre[n], 0, 1'b0});
    di_k.push_back(k[n]);
  end
  env.test_name = "sic_data_independence";

  // a level of 0 dB makes every main-window detection a candidate, so the strong run has more
  // candidates than K
  di_gamma = 'h000100;
  di_run(seq, 61, 'hD400);

  // no candidate on noise, K cancelled preambles on strong preambles, in the model's records
  for (int n = 0; n < seq.size(); n++) begin
    for (int f = 0; f < di_occs[DI_NOISE][n].fdm; f++) begin
      rec_t noise_rec;
      rec_t strong_rec;
      // records of each run are computed while its samples are set, so an occasion without
      // records cannot be judged afterwards
      if (di_occs[DI_NOISE][n].reason != R_ACCEPT || di_occs[DI_STRONG][n].reason != R_ACCEPT ||
          !di_occs[DI_NOISE][n].computed || !di_occs[DI_STRONG][n].computed)
        continue;
      env.model_record(di_occs[DI_NOISE][n], f, noise_rec);
      env.model_record(di_occs[DI_STRONG][n], f, strong_rec);
      $display("sic_data_independence: occasion %0d K %0d fo %0d, cancelled {%s} on noise, {%s} on strong preambles",
               n, k[n], f, env.cancelled_text(noise_rec), env.cancelled_text(strong_rec));
      if (env.cancelled_count(noise_rec) != 0)
        env.fail($sformatf("testbench: occasion %0d fo %0d cancels on noise", n, f));
      if (env.cancelled_count(strong_rec) != k[n])
        env.fail($sformatf("testbench: occasion %0d fo %0d cancels %0d of K = %0d on strong preambles",
                           n, f, env.cancelled_count(strong_rec), k[n]));
    end
  end
  env.report_end();
endtask
