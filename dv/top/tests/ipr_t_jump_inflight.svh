localparam int INFLIGHT_FRAME = 700;
localparam int INFLIGHT_SLOT = 5;
localparam real INFLIGHT_UE_DELAY = -52000.0;

// first symbol of a long format that arms at or after the time given, optionally with its prefix
// starting at least 1,000 samples after that time as well
function automatic int inflight_symbol(inout int unsigned desc[256], input int sfn,
                                       input int subframe, input int after, input bit clear_prefix);
  int lsym, t_sym, cp_ext, seq_start, last, arm;
  for (int l0 = 0; l0 < 14; l0++) begin
    void'(ipr_desc_set_time(desc, sfn, subframe, 0, l0, 0, -1));
    void'(ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm));
    if (ipr_time_diff(arm, after) >= 0 &&
        (!clear_prefix || ipr_time_diff(seq_start - cp_ext, after) >= 1000))
      return l0;
  end
  return -1;
endfunction

task automatic test_jump_inflight();
  int unsigned inflight[256];
  int unsigned cancelled[256];
  int unsigned overlapping[256];
  int unsigned after[256];
  ipr_tb_occ armed;
  ipr_tb_occ unarmed;
  ipr_tb_occ occ;
  int old_time;
  int shift;
  int inflight_end;
  int cancelled_end;
  int signal_end;

  env.test_name = "jump_inflight";
  env.watchdog_cycles = 2_000_000;
  env.bring_up();

  // The in-flight occasion takes samples under the old labels and then under the new ones, while
  // the model reads the old labels throughout. Noise is drawn from the labels, so it is turned off,
  // and no preamble may reach the part of its window after the jump under either labelling.
  ipr_gen_set_noise(-300.0);

  // format 0 from subframe 0 into slot 1, its preamble pulled early to end before strobe 1
  env.make_occasion(inflight, FMT_0, SCS_1K25, L_839, 0, 0, 8'h01, 'hE01, SFN0, 0, 0, 0, 129, 104,
                    8);
  env.add_ue(inflight, 0, 3, INFLIGHT_UE_DELAY, -18.0, 8'h01);
  env.push(inflight, armed);
  inflight_end = armed.last + armed.support + 1;
  signal_end = armed.seq_start + ipr_desc_field(inflight, "NU") + int'(INFLIGHT_UE_DELAY);
  if (ipr_time_diff(env.rx.slot_time(1), signal_end) < 1000 ||
      ipr_time_diff(env.rx.slot_time(1), armed.seq_start) < 1000 ||
      ipr_time_diff(armed.last, env.rx.slot_time(1)) < 1000)
    env.fail("testbench: strobe 1 does not fall inside the in-flight occasion after its preamble");

  // the next format 0 arms after it and is cancelled by the jump
  env.make_occasion(cancelled, FMT_0, SCS_1K25, L_839, 0, 0, 8'h01, 'hE02, SFN0, 0, 0, 0, 129,
                    104, 8);
  if (inflight_symbol(cancelled, SFN0, 0, inflight_end, 0) < 0)
    env.fail("testbench: no symbol for the cancelled occasion");
  env.push(cancelled, unarmed);
  cancelled_end = unarmed.last + unarmed.support + 1;
  if (armed.reason != R_ACCEPT || unarmed.reason != R_ACCEPT)
    env.fail("testbench: the model does not accept both occasions before the jump");
  env.publish();

  // strobe 1 announces another frame and slot on the period
  env.wait_until(env.rx.slot_cycle[0] + 100_000);
  old_time = env.rx.slot_time(1);
  env.jump_labels(1, INFLIGHT_FRAME, INFLIGHT_SLOT);
  shift = ipr_time_diff(env.rx.slot_time(1), old_time);
  env.wait_until(env.rx.slot_cycle[1] + 400);

  // C0 arming inside the in-flight window, without a preamble of its own
  env.make_short(overlapping, FMT_C0, SCS_30K, 0, 8'h01, 'hE03, INFLIGHT_FRAME, INFLIGHT_SLOT / 2,
                 INFLIGHT_SLOT % 2, 1, 0, -1, 61, 2, 64);
  env.push(overlapping, occ);
  if (ipr_time_diff(occ.arm, env.rx.slot_time(1)) < 2000 ||
      ipr_time_diff(inflight_end + shift, occ.arm) <= 0)
    env.fail("testbench: C0 does not arm inside the in-flight window");
  if (occ.reason != R_ORDER)
    env.fail($sformatf("model gives %s for the C0 inside the in-flight window, ORDER expected",
                       reason_name(occ.reason)));

  // format 0 after the in-flight window and inside the cancelled one, its preamble clear of both
  env.make_occasion(after, FMT_0, SCS_1K25, L_839, 0, 0, 8'h01, 'hE04, INFLIGHT_FRAME, 0, 0, 0,
                    129, 104, 8);
  if (inflight_symbol(after, INFLIGHT_FRAME, INFLIGHT_SLOT / 2, inflight_end + shift, 1) < 0)
    env.fail("testbench: no symbol after the in-flight window");
  env.add_ue(after, 0, 5, 0.0, -18.0, 8'h01);
  env.push(after, occ);
  env.expect_detection(occ, 0, 5, 0.0);
  occ.others_ok = 1;
  if (ipr_time_diff(occ.arm, unarmed.arm + shift) < 0 ||
      ipr_time_diff(cancelled_end + shift, occ.arm) <= 0)
    env.fail("testbench: format 0 does not arm inside the cancelled window");
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("model gives %s for the format 0 after the in-flight window, ACCEPT expected",
                       reason_name(occ.reason)));
  env.publish();
  env.drain();

  env.check_counter(REG_CNT_ACCEPT, 3, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, 1, "CNT_REJECT");
  env.check_counter(REG_CNT_TIMEJUMP, 1, "CNT_TIMEJUMP");
  env.report_end();
endtask
