localparam int SKIRT_PRE = 3;
localparam real SKIRT_BIN = 16.0;
localparam real SKIRT_LAST = 23.0 * SKIRT_BIN;
localparam real SKIRT_NOISE = -52.0;
localparam real SKIRT_POWER = -12.0;

// one root, ten preambles with windows of 13; bin 23 of preamble 3 is the last bin of its
// window, and the window of preamble 2 starts one bin later
task automatic skirt_occasion(int slot, int l0, real error, bit second_path, int cookie,
                              output ipr_tb_occ occ);
  int unsigned desc[256];
  int ue;
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h0F, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 29, 13, 10);
  env.set_k(desc, 1);
  ue = ipr_gen_add_ue(desc, 0, SKIRT_PRE, SKIRT_LAST + error, SKIRT_POWER, 0.0,
                      second_path ? 2 : 1, 8'h0F);
  if (ue < 0) env.fail("testbench: UE not added");
  if (second_path && ipr_gen_set_path(ue, 1, SKIRT_BIN, -6.0) < 0)
    env.fail("testbench: second path not set");
  env.push(desc, occ);
  // the second path pulls the estimate, so only the single path is held to its delay
  env.expect_detection(occ, 0, SKIRT_PRE, second_path ? -1.0 : SKIRT_LAST + error);
endtask

// the strong preamble is cancelled
function automatic void skirt_intent(ipr_tb_occ occ);
  rec_t rec;
  real level;
  env.model_record(occ, 0, rec);
  if (!ipr_rec_cancelled(rec, SKIRT_PRE)) begin
    env.fail($sformatf("testbench: occasion %0d, the model does not cancel preamble %0d",
                       occ.dindex, SKIRT_PRE));
    return;
  end
  level = 10.0 * $log10(real'(rec[9+2*SKIRT_PRE]) / real'(rec[6] == 0 ? 1 : rec[6]));
  $display("sic_skirt: occasion %0d, preamble %0d at %0.1f dB over the first search's noise floor",
           occ.dindex, SKIRT_PRE, level);
endfunction

task automatic test_sic_skirt();
  real errors_single[5] = '{-2.0, -1.0, 0.0, 1.0, 2.0};
  real errors_paths[3] = '{-2.0, 0.0, 2.0};
  ipr_tb_occ all[$];
  ipr_tb_occ occ;
  int n = 0;

  env.test_name = "sic_skirt";
  env.watchdog_cycles = 1_300_000;
  env.bring_up();
  env.check_gamma_values();
  ipr_gen_set_noise(SKIRT_NOISE);

  // 40 dB over the noise at the input, with delay errors up to an eighth of a bin, one path,
  // then a second path one bin later at -6 dB
  foreach (errors_single[i]) begin
    skirt_occasion(n / 3, 2 + 4 * (n % 3), errors_single[i], 0, 'h5100 + n, occ);
    all.push_back(occ);
    n++;
  end
  foreach (errors_paths[i]) begin
    skirt_occasion(n / 3, 2 + 4 * (n % 3), errors_paths[i], 1, 'h5100 + n, occ);
    all.push_back(occ);
    n++;
  end
  env.publish();

  env.drain();
  foreach (all[i]) skirt_intent(all[i]);
  env.report_end();
endtask
