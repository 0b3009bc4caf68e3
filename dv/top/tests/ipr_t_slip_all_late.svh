localparam int ALL_LATE_LEAD = 6000;
localparam int ALL_LATE_ROUNDS = 3;
localparam int ALL_LATE_PRE = 1;
localparam real ALL_LATE_DELAY = 5.0;
localparam int ALL_LATE_TAIL = 250;

// first cycle in which the block offers a record write
bit all_late_watch = 0;
longint all_late_first_write = -1;

always @(posedge env.clk) begin
  if (all_late_watch && all_late_first_write < 0 && (env.m_axi_awvalid || env.m_axi_wvalid))
    all_late_first_write = env.cycle;
end

// the prefix of a short occasion is stretched so that its last kept sample is last_time
function automatic void all_late_end_at(ref int unsigned desc[256], input int last_time);
  int lsym;
  int t_sym;
  int cp_ext;
  int seq_start;
  int last;
  int arm;
  void'(ipr_occasion_times(desc, env.act_offset, lsym, t_sym, cp_ext, seq_start, last, arm));
  desc[3] += ipr_time_diff(last_time, last);
  void'(ipr_occasion_times(desc, env.act_offset, lsym, t_sym, cp_ext, seq_start, last, arm));
  if (last != last_time) env.fail("testbench: last kept sample not placed");
endfunction

// C0 at L = 139, one root (u = 5) of four preambles with N_cs = 34, a UE on preamble 1 at
// 700 rms on the streams of mask, and the last kept sample at last_time if one is given
task automatic all_late_occasion(int k, int l0, int mask, int cookie, output ipr_tb_occ occ,
                                 input int last_time = -1);
  int unsigned desc[256];
  int num = env.rx.plan_slot[k];
  env.make_short(desc, FMT_C0, SCS_30K, 0, mask, cookie, env.rx.plan_sfn[k], num / 2, num % 2, l0,
                 0, -1, 5, 34, 4);
  if (last_time >= 0) all_late_end_at(desc, last_time);
  env.add_ue(desc, 0, ALL_LATE_PRE, ALL_LATE_DELAY, 20.0 * $log10(700.0 / 32768.0), mask);
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s", occ.dindex, reason_name(occ.reason)));
  occ.single_pre[0] = ALL_LATE_PRE;
  occ.single_delay[0] = ALL_LATE_DELAY;
endtask

// format 3 in the wide mode at l = 2 of slot 0, FDM 2 and 48 roots. One repetition keeps its
// window inside the slot, and its 96 correlator jobs of 256 clocks hold its records back until
// after the slip.
task automatic all_late_heavy(int mask, int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_occasion(desc, FMT_3, SCS_5K, L_839, 1, 1, mask, cookie, SFN0, 0, 0, 2, 1, 0, 48);
  desc[0][11:8] = 4'd1;
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s", occ.dindex, reason_name(occ.reason)));
endtask

// records as written, for the log
function automatic void all_late_show(ipr_tb_occ occ, longint slip_round);
  foreach (env.mem.log[i]) begin
    ipr_tb_write e = env.mem.log[i];
    int unsigned head = e.beats[0][31:0];
    string text = "";
    if (e.beats[0][63:48] != 16'(occ.dindex)) continue;
    for (int p = 0; p < 64; p++) begin
      bit [127:0] beat = e.beats[2+p/2];
      bit [63:0] entry = beat[64*(p%2)+:64];
      if (entry[0])
        text = {text, $sformatf(", preamble %0d at %0.2f samples", p, real'(entry[31:8]) / 16.0)};
    end
    $display("d%0d smask %h: record %0d clocks after the slip round, status %0d %s ndet %0d%s",
             occ.dindex, 8'(occ.smask), e.aw_cycle - slip_round, head[3:0],
             reason_name(int'(head[7:4])), head[22:16], text);
  end
endfunction

task automatic test_slip_all_late();
  ipr_tb_occ heavy;
  ipr_tb_occ lone;
  ipr_tb_occ after;
  longint slip_round;

  env.test_name = "slip_all_late";
  env.watchdog_cycles = 700_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);
  all_late_watch = 1;

  // slot 0: stream 0, then stream 7 alone up to 250 samples before slot 1
  all_late_heavy(8'h01, 'h7A0, heavy);
  all_late_occasion(0, 12, 8'h80, 'h7A1, lone, env.rx.slot_time(1) - ALL_LATE_TAIL);

  // slot 1: every stream realigned
  all_late_occasion(1, 0, 8'hFF, 'h7A2, after);
  env.publish();

  // every stream takes three extra samples 6,000 samples before slot 1, so each first-of-slot
  // sample of slot 1 is three rounds late
  for (int s = 0; s < 8; s++)
    env.rx.inject(s, env.rx.INJ_OVERFLOW, 0, env.rx.slot_len(0) - ALL_LATE_LEAD, ALL_LATE_ROUNDS);
  env.slip_damage(8'hFF, 1, ALL_LATE_ROUNDS);

  env.drain();
  slip_round = env.rx.slot_cycle[1] + 64;
  all_late_show(heavy, slip_round);
  all_late_show(lone, slip_round);
  all_late_show(after, slip_round);

  // the mark is due 64 clocks after the round of the slip, and no record may have started by then
  if (all_late_first_write < slip_round + 64)
    env.fail($sformatf("testbench: first record write offered at %0d, slip mark due at %0d",
                       all_late_first_write, slip_round + 64));

  env.check_counter(REG_CNT_ACCEPT, 3, "CNT_ACCEPT");
  env.check_counter(REG_CNT_RECORD, 4, "CNT_RECORD");
  env.check_counter(REG_CNT_SLIP, 8, "CNT_SLIP");
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  env.check_counter(REG_CNT_TIMEJUMP, 0, "CNT_TIMEJUMP");
  env.check_counter(REG_CNT_STROBE_ERR, 0, "CNT_STROBE_ERR");
  for (int s = 0; s < 8; s++)
    env.check_counter(REG_CNT_STREAM_ERR + 4 * s, 0, $sformatf("CNT_STREAM_ERR[%0d]", s));
  env.expect_reg(REG_INT_STATUS, (1 << INT_RECORD) | (1 << INT_SLIP),
                 (1 << INT_RECORD) | (1 << INT_SLIP) | (1 << INT_TIMEJUMP), "INT_STATUS");
  $display("[%0d] end of slip_all_late", env.cycle);
  env.report_end();
endtask
