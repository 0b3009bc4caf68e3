// format 3, L = 1151 in the wide mode, L = 571 without it, and L = 139 at 15 kHz with FDM 8,
// with short tables whose detections follow the samples
task automatic test_data_independence_wide();
  int fmt[6] = '{FMT_3, FMT_C2, FMT_A3, FMT_3, FMT_B3, FMT_B4};
  int scs[6] = '{SCS_5K, SCS_15K, SCS_15K, SCS_5K, SCS_30K, SCS_15K};
  int lcode[6] = '{L_839, L_1151, L_139, L_839, L_571, L_1151};
  int wide[6] = '{0, 1, 0, 1, 0, 1};
  int fdm_log2[6] = '{1, 0, 3, 0, 1, 1};
  int smask[6] = '{'h81, 'h7E, 'hFF, 'hF0, 'h24, 'h3C};
  int root[6] = '{400, 600, 41, 500, 150, 900};
  int ncs[6] = '{13, 17, 13, 13, 8, 17};
  int npre[6] = '{64, 64, 8, 64, 16, 12};
  int alias_every[6] = '{3, 0, 0, 0, 0, 0};
  di_desc_t seq[$];

  for (int n = 0; n < 6; n++)
    seq.push_back('{fmt[n], scs[n], lcode[n], wide[n], fdm_log2[n], smask[n], root[n], ncs[n],
                    npre[n], alias_every[n], 1'b1});
  env.test_name = "data_independence_wide";
  di_run(seq, 61, 'hD100);
  env.report_end();
endtask
