// formats 1 and 2, and a short table of N_cs = 0 whose detections follow the samples
task automatic test_data_independence_long();
  int fmt[3] = '{FMT_1, FMT_A1, FMT_2};
  int scs[3] = '{SCS_1K25, SCS_30K, SCS_1K25};
  int lcode[3] = '{L_839, L_139, L_839};
  int fdm_log2[3] = '{1, 1, 0};
  int smask[3] = '{'hFF, 'h18, 'hC3};
  int root[3] = '{200, 50, 300};
  int ncs[3] = '{13, 0, 13};
  int npre[3] = '{64, 4, 64};
  di_desc_t seq[$];

  for (int n = 0; n < 3; n++)
    seq.push_back('{fmt[n], scs[n], lcode[n], 0, fdm_log2[n], smask[n], root[n], ncs[n],
                    npre[n], n == 1 ? 0 : 1, 1'b1});
  env.test_name = "data_independence_long";
  di_run(seq, 81, 'hD200);
  env.report_end();
endtask
