localparam int LATE_EARLY_LEAD = 6000;
localparam int LATE_EARLY_ROUNDS = 3;
localparam int LATE_EARLY_TAIL = 250;
localparam int LATE_EARLY_PRE = 2;
localparam real LATE_EARLY_DELAY = 5.0;

// first cycle from a part's start in which the block offers a record write
longint late_early_from[2] = '{-1, -1};
longint late_early_first_write[2] = '{-1, -1};

always @(posedge env.clk) begin
  for (int p = 0; p < 2; p++)
    if (late_early_from[p] >= 0 && env.cycle >= late_early_from[p] &&
        late_early_first_write[p] < 0 && (env.m_axi_awvalid || env.m_axi_wvalid))
      late_early_first_write[p] = env.cycle;
end

// the streams of late take three extra samples 6,000 samples before slot k, so their
// first-of-slot samples of slot k are three rounds late, and the streams of early carry a
// second first-of-slot flag on sample 1, which reaches the head in the next round
function automatic void late_early_streams(int k, int late, int early);
  for (int s = 0; s < 8; s++) begin
    if (late[s])
      env.rx.inject(s, env.rx.INJ_OVERFLOW, k - 1, env.rx.slot_len(k - 1) - LATE_EARLY_LEAD,
                    LATE_EARLY_ROUNDS);
    if (early[s]) env.rx.flag_extra(s, k, 1);
  end
  env.slip_damage(late, k, LATE_EARLY_ROUNDS);

  // the held sample is dropped once the buffer fills, and the stream stays damaged until its
  // first-of-slot sample of slot k + 1
  env.add_damage(early, env.rx.slot_time(k), env.rx.slot_time(k + 1));
endfunction

// C0 at L = 139, one root (u = 5) of four preambles with N_cs = 34, a UE on preamble 2 at
// 700 rms on the streams of mask, and the window, filter support included, closing at
// window_end if one is given
task automatic late_early_occasion(int k, int l0, int mask, int cookie, output ipr_tb_occ occ,
                                   input int window_end = -1);
  int unsigned desc[256];
  int num = env.rx.plan_slot[k];
  env.make_short(desc, FMT_C0, SCS_30K, 0, mask, cookie, env.rx.plan_sfn[k], num / 2, num % 2, l0,
                 0, -1, 5, 34, 4);
  if (window_end >= 0) all_late_end_at(desc, window_end - support_of(desc));
  env.add_ue(desc, 0, LATE_EARLY_PRE, LATE_EARLY_DELAY, 20.0 * $log10(700.0 / 32768.0), mask);
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s", occ.dindex, reason_name(occ.reason)));
  occ.single_pre[0] = LATE_EARLY_PRE;
  occ.single_delay[0] = LATE_EARLY_DELAY;
endtask

// slot k must raise SLIP and count slips in total, and irq follows INT_STATUS.SLIP alone
task automatic late_early_status(int k, int slips);
  env.wait_until(env.rx.slot_cycle[k] - 2000);
  env.expect_reg(REG_INT_STATUS, 0, 1 << INT_SLIP, "INT_STATUS.SLIP before the slips");
  if (env.irq) env.fail("irq high before the slips");
  env.wait_until(env.rx.slot_cycle[k] + 4000);
  env.check_counter(REG_CNT_SLIP, slips, "CNT_SLIP");
  env.expect_reg(REG_INT_STATUS, 1 << INT_SLIP, 1 << INT_SLIP, "INT_STATUS.SLIP");
  if (!env.irq) env.fail("irq low with SLIP pending and enabled");
  env.wr(REG_INT_STATUS, 1 << INT_SLIP);
  env.wait_cycles(4);
  if (env.irq) env.fail("irq high after INT_STATUS.SLIP was cleared");
endtask

// the records of part p may start only after the marks of the slips at slot k are due, 64
// clocks after the round of sample 1
function automatic void late_early_due(int p, int k);
  longint due = env.rx.slot_cycle[k] + 64 + 4 + 64;
  if (late_early_first_write[p] < due)
    env.fail($sformatf("testbench: first record write offered at %0d, slip marks due at %0d",
                       late_early_first_write[p], due));
endfunction

task automatic test_slip_late_early();
  ipr_tb_occ closed_a;
  ipr_tb_occ held_a;
  ipr_tb_occ clean_a;
  ipr_tb_occ after_a;
  ipr_tb_occ closed_b;
  ipr_tb_occ late_b;
  ipr_tb_occ held_b;
  ipr_tb_occ after_b;

  env.test_name = "slip_late_early";
  env.watchdog_cycles = 2_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);
  env.wr(REG_INT_ENABLE, 1 << INT_SLIP);
  env.wr(REG_INT_STATUS, 32'hFF);

  // streams 6 and 7 late at slot 2 and early in the next round
  late_early_occasion(1, 12, 8'h80, 'h7C0, closed_a, env.rx.slot_time(2) - LATE_EARLY_TAIL);
  late_early_occasion(2, 2, 8'hC0, 'h7C1, held_a);
  late_early_occasion(2, 6, 8'h3F, 'h7C2, clean_a);
  late_early_occasion(3, 2, 8'hC0, 'h7C3, after_a);
  env.publish();
  late_early_streams(2, 8'hC0, 8'hC0);
  late_early_from[0] = env.rx.slot_cycle[1];
  late_early_status(2, 4);

  // every stream late at slot 5, streams 0 to 5 also early in the next round
  late_early_occasion(4, 12, 8'h80, 'h7C4, closed_b, env.rx.slot_time(5) - LATE_EARLY_TAIL);
  late_early_occasion(5, 2, 8'hC0, 'h7C5, late_b);
  late_early_occasion(5, 6, 8'h3F, 'h7C6, held_b);
  late_early_occasion(6, 2, 8'hFF, 'h7C7, after_b);
  env.publish();
  late_early_streams(5, 8'hFF, 8'h3F);
  late_early_from[1] = env.rx.slot_cycle[4];
  late_early_status(5, 4 + 14);

  env.drain();
  foreach (late_early_from[p]) late_early_due(p, p == 0 ? 2 : 5);
  all_late_show(closed_a, env.rx.slot_cycle[2] + 64);
  all_late_show(closed_b, env.rx.slot_cycle[5] + 64);

  // the model's reason for each occasion, from the damage intervals above
  if (env.expected_reason(closed_a) != R_STREAM || env.expected_reason(held_a) != R_STREAM ||
      env.expected_reason(closed_b) != R_STREAM || env.expected_reason(held_b) != R_STREAM)
    env.fail("testbench: an occasion before or across the slips is not expected STREAM");
  if (env.expected_reason(clean_a) != R_ACCEPT || env.expected_reason(after_a) != R_ACCEPT ||
      env.expected_reason(late_b) != R_ACCEPT || env.expected_reason(after_b) != R_ACCEPT)
    env.fail("testbench: an occasion clear of the damage is not expected valid");

  env.check_counter(REG_CNT_ACCEPT, 8, "CNT_ACCEPT");
  env.check_counter(REG_CNT_RECORD, 8, "CNT_RECORD");
  env.check_counter(REG_CNT_SLIP, 4 + 14, "CNT_SLIP");
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  env.check_counter(REG_CNT_TIMEJUMP, 0, "CNT_TIMEJUMP");
  env.check_counter(REG_CNT_STROBE_ERR, 0, "CNT_STROBE_ERR");
  for (int s = 0; s < 8; s++)
    env.check_counter(REG_CNT_STREAM_ERR + 4 * s, 0, $sformatf("CNT_STREAM_ERR[%0d]", s));
  env.expect_reg(REG_INT_STATUS, 1 << INT_RECORD,
                 (1 << INT_RECORD) | (1 << INT_STREAM_ERR) | (1 << INT_SLIP) | (1 << INT_TIMEJUMP),
                 "INT_STATUS");
  $display("[%0d] end of slip_late_early", env.cycle);
  env.report_end();
endtask
