// formats 1 to 3, L = 1151 in the wide mode, L = 571 without it, L = 139 at 15 kHz with FDM 8,
// and short tables whose detections follow the samples
task automatic test_data_independence_wide();
  int fmt[9] = '{FMT_1, FMT_3, FMT_C2, FMT_A3, FMT_A1, FMT_3, FMT_B3, FMT_2, FMT_B4};
  int scs[9] = '{SCS_1K25, SCS_5K, SCS_15K, SCS_15K, SCS_30K, SCS_5K, SCS_30K, SCS_1K25,
                 SCS_15K};
  int lcode[9] = '{L_839, L_839, L_1151, L_139, L_139, L_839, L_571, L_839, L_1151};
  int wide[9] = '{0, 0, 1, 0, 0, 1, 0, 0, 1};
  int fdm_log2[9] = '{1, 1, 0, 3, 1, 0, 1, 0, 1};
  int smask[9] = '{'hFF, 'h81, 'h7E, 'hFF, 'h18, 'hF0, 'h24, 'hC3, 'h3C};
  int root[9] = '{200, 400, 600, 41, 50, 500, 150, 300, 900};
  int ncs[9] = '{13, 13, 17, 13, 0, 13, 8, 13, 17};
  int npre[9] = '{64, 64, 64, 8, 4, 64, 16, 64, 12};
  int alias_every[9] = '{1, 3, 0, 0, 0, 0, 0, 1, 0};
  di_desc_t seq[$];

  for (int n = 0; n < 9; n++)
    seq.push_back('{fmt[n], scs[n], lcode[n], wide[n], fdm_log2[n], smask[n], root[n], ncs[n],
                    npre[n], alias_every[n], 1'b1});
  env.test_name = "data_independence_wide";
  di_run(seq, 61, 'hD100);
  env.report_end();
endtask
