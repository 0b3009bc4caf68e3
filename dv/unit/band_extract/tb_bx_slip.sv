`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_bx_slip;

  localparam int CXW = `IPR_CX_W;
  localparam int SLOT = `IPR_SLOT_SAMPLES;
  localparam int FIRST_SLOT = 100;
  localparam int S1 = FIRST_SLOT + SLOT;
  localparam int S2 = FIRST_SLOT + 2 * SLOT;
  localparam int S3 = FIRST_SLOT + 3 * SLOT;
  localparam int S4 = FIRST_SLOT + 4 * SLOT;
  localparam int S5 = FIRST_SLOT + 5 * SLOT;
  localparam int S6 = FIRST_SLOT + 6 * SLOT;
  localparam int S7 = FIRST_SLOT + 7 * SLOT;
  localparam int S8 = FIRST_SLOT + 8 * SLOT;
  localparam int S9 = FIRST_SLOT + 9 * SLOT;
  localparam int S10 = FIRST_SLOT + 10 * SLOT;
  localparam int S11 = FIRST_SLOT + 11 * SLOT;
  localparam int S12 = FIRST_SLOT + 12 * SLOT;
  localparam int S13 = FIRST_SLOT + 13 * SLOT;
  localparam int S14 = FIRST_SLOT + 14 * SLOT;
  localparam int S15 = FIRST_SLOT + 15 * SLOT;
  localparam int S16 = FIRST_SLOT + 16 * SLOT;
  localparam int S17 = FIRST_SLOT + 17 * SLOT;
  localparam int S18 = FIRST_SLOT + 18 * SLOT;
  localparam int S19 = FIRST_SLOT + 19 * SLOT;
  localparam int S20 = FIRST_SLOT + 20 * SLOT;
  localparam int MAX_OCC = 128;
  localparam int MAX_SLIP = 96;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic           ing_valid;
  logic [    1:0] ing_phase;
  logic [   63:0] ing_data;
  logic [    1:0] ing_bad;
  logic [   31:0] ing_time;
  logic [    7:0] ing_slip;
  logic           arm_fire;
  logic [    3:0] arm_tag;
  logic [    3:0] ctx_rd_tag;
  logic [CXW-1:0] ctx_rd_hdr;
  logic           bad_set;
  logic [    3:0] bad_tag;
  logic [    1:0] bx_valid;
  logic [    5:0] bx_stream;
  logic [   63:0] bx_data;
  logic [   39:0] bx_index;
  logic [    3:0] bx_tag;
  logic           bx_idle;

  ipr_band_extract dut (.*);

  // context table stub
  logic [CXW-1:0] ctx_mem[16];
  always @(posedge clk) ctx_rd_hdr <= ctx_mem[ctx_rd_tag];

  // occasions
  int occ_n = 0;
  int occ_arm[MAX_OCC];
  int occ_end[MAX_OCC];
  int occ_last[MAX_OCC];
  int occ_mask[MAX_OCC];
  int occ_tag[MAX_OCC];
  int occ_admit[MAX_OCC];
  logic [CXW-1:0] occ_hdr[MAX_OCC];
  int occ_bad_seen[MAX_OCC];
  bit occ_expect_bad[MAX_OCC];
  int tag_owner[16];

  // slips: stream, round, and the round the stream is good again
  int slip_n = 0;
  int slip_stream[MAX_SLIP];
  int slip_round[MAX_SLIP];
  int slip_realign[MAX_SLIP];

  int n_rounds;
  int errors = 0;
  int compares = 0;
  int marked = 0;

  function automatic int decim(int mode);
    return mode == 0 ? 1 : mode == 1 ? 2 : mode == 2 ? 3 : 12;
  endfunction
  function automatic int lead(int mode);
    return mode <= 1 ? 256 : 2048;
  endfunction
  function automatic int support(int mode);
    return mode <= 1 ? 128 : 1024;
  endfunction

  // admit is the round at which the descriptor takes its context
  task automatic add_occasion(int mode, int fft_log2, int arm, int mask, int tag, int admit);
    int o = occ_n;
    int kept = 1 << fft_log2;
    int last = arm + lead(mode) + kept * decim(mode) - 1;
    logic [CXW-1:0] hdr = '0;
    occ_n++;
    occ_arm[o] = arm;
    occ_end[o] = last + support(mode);
    occ_last[o] = last;
    occ_mask[o] = mask;
    occ_tag[o] = tag;
    occ_admit[o] = admit;
    occ_bad_seen[o] = 0;
    hdr[`IPR_CX_DEC] = mode;
    hdr[`IPR_CX_NCO] = $urandom;
    hdr[`IPR_CX_SMASK] = mask;
    hdr[`IPR_CX_NREP] = 1;
    hdr[`IPR_CX_FFT_LOG2] = fft_log2;
    hdr[`IPR_CX_ARM_T] = arm;
    hdr[`IPR_CX_SEQ_T] = arm + lead(mode);
    hdr[`IPR_CX_LAST_T] = last;
    occ_hdr[o] = hdr;
  endtask

  // outcome a case is written for, checked against the rule before the run
  int planned[$];
  bit planned_bad[$];
  task automatic add_planned(int arm, int mask, int tag, int admit, bit bad);
    add_occasion(0, 6, arm, mask, tag, admit);
    planned.push_back(occ_n - 1);
    planned_bad.push_back(bad);
  endtask

  // an early slip is realigned at the next slot start, a late one a slot on
  task automatic add_slip(int stream, int round);
    int s = slip_n;
    slip_n++;
    slip_stream[s]  = stream;
    slip_round[s]   = round;
    slip_realign[s] = FIRST_SLOT + ((round - FIRST_SLOT) / SLOT + 1) * SLOT;
  endtask

  // a late one found in the buffer is taken at the slip round itself
  task automatic add_late_slip(int stream, int round);
    add_slip(stream, round);
    slip_realign[slip_n-1] = round + 1;
  endtask

  function automatic bit is_bad(int stream, int round);
    if (round < FIRST_SLOT) return 1;
    for (int k = 0; k < slip_n; k++)
    if (slip_stream[k] == stream && round >= slip_round[k] && round < slip_realign[k]) return 1;
    return 0;
  endfunction

  // the last slot start before the slip at which the stream was good
  function automatic int last_check(int stream, int round);
    int start = -1;
    for (int c = FIRST_SLOT; c < round; c += SLOT) if (!is_bad(stream, c)) start = c;
    return start;
  endfunction

  // expected outcome of every occasion, from the rule alone
  task automatic expect_marks();
    for (int o = 0; o < occ_n; o++) begin
      bit bad = 0;
      for (int s = 0; s < 8; s++) begin
        if (!occ_mask[o][s]) continue;
        if (occ_arm[o] < FIRST_SLOT) bad = 1;
        for (int k = 0; k < slip_n; k++)
        if (slip_stream[k] == s && occ_arm[o] < slip_realign[k] && occ_end[o] >= slip_round[k])
          bad = 1;
      end
      for (int k = 0; k < slip_n; k++) begin
        int start = last_check(slip_stream[k], slip_round[k]);
        bit gone = 0;
        for (int p = 0; p < occ_n; p++)
        if (p != o && occ_tag[p] == occ_tag[o] && occ_admit[p] > occ_admit[o] &&
              occ_admit[p] <= slip_round[k])
          gone = 1;
        if (start < 0) $fatal(1, "slip %0d has no good check before it", k);
        if (occ_mask[o][slip_stream[k]] && !gone && occ_arm[o] <= slip_round[k] &&
            occ_end[o] >= start)
          bad = 1;
      end
      occ_expect_bad[o] = bad;
    end
  endtask

  // drive: arm_fire and the slip pulse ahead of a round, lanes after it
  int cyc = 0;
  always @(posedge clk) begin
    int r, p, rl, ph;
    if (rst_n) cyc <= cyc + 1;
    r = cyc / 4;
    p = cyc % 4;
    arm_fire  <= 0;
    ing_valid <= 0;
    ing_slip  <= '0;
    if (rst_n) begin
      if (p == 3) begin
        for (int o = 0; o < occ_n; o++)
        if (occ_arm[o] == r + 1) begin
          arm_fire <= 1;
          arm_tag  <= occ_tag[o];
        end
      end
      if (p == 0) begin
        for (int o = 0; o < occ_n; o++)
        if (occ_admit[o] == r) begin
          ctx_mem[occ_tag[o]]   = occ_hdr[o];
          tag_owner[occ_tag[o]] = o;
        end
        for (int k = 0; k < slip_n; k++) if (slip_round[k] == r) ing_slip[slip_stream[k]] <= 1'b1;
      end
      rl = (cyc - 1) / 4;
      if (cyc >= 1 && rl < n_rounds) begin
        ph = (cyc - 1) % 4;
        ing_valid <= 1;
        ing_phase <= ph;
        ing_time  <= rl;
        ing_data  <= '0;
        ing_bad   <= {is_bad(2 * ph + 1, rl), is_bad(2 * ph, rl)};
      end
    end
  end

  // the schedule must make a slip mark wait for a damage mark and for an
  // arm's header read, and match a tag in the clock it arms again
  int blocked_marks = 0;
  int arm_waits = 0;
  int arm_kills = 0;
  always @(posedge clk) begin
    if (rst_n && bad_set) occ_bad_seen[tag_owner[bad_tag]]++;
    if (rst_n && dut.u_slip.mark_valid && dut.u_slip.mark_block) blocked_marks++;
    if (rst_n && arm_fire && dut.u_slip.pending_reg != 0) arm_waits++;
    if (rst_n && (dut.u_slip.match & dut.u_slip.open_onehot) != 0) arm_kills++;
  end

  initial begin
    int watchdog;
    int good_cases[ 9] = '{0, 3, 5, 7, 9, 10, 11, 12, 19};
    int bad_cases [11] = '{1, 2, 4, 6, 8, 13, 14, 15, 16, 17, 18};
    int late_good[4] = '{36, 37, 38, 42};
    int late_bad[4] = '{35, 39, 40, 41};
    int realign_good[1] = '{45};
    int realign_bad[2] = '{43, 44};
    int every_late_good[2] = '{48, 49};
    int every_late_bad[3] = '{46, 47, 50};

    // windows ordered in time, tags unique except contexts taken again
    add_occasion(0, 6, S1 - 895, 8'b0010_0100, 0, 0);  // ends before the check
    add_occasion(0, 6, S1 - 447, 8'b0000_0100, 1, 0);  // ends at the check
    add_occasion(3, 4, S1 + 5000, 8'b0000_1100, 2, 0);  // closed before slip 0
    add_occasion(0, 6, S1 + 9000, 8'b0000_1010, 3, 0);  // no slipped stream
    add_occasion(2, 5, S1 + 10000, 8'b0010_0000, 4, 0);  // closed before slip 3
    add_occasion(0, 6, S1 + 14000, 8'b0010_0000, 5, 0);  // context taken before slip 3
    add_occasion(1, 6, S1 + 19800, 8'b0000_0100, 6, 0);  // open at slip 0
    add_occasion(0, 6, S1 + 24000, 8'b0001_0000, 3, S1 + 21000);  // context taken before slip 1
    add_occasion(0, 6, S1 + 30000, 8'b0000_0100, 7, 0);  // stream damaged
    add_occasion(0, 6, S1 + 35001, 8'b0000_0010, 3, S1 + 34000);  // arms one after slip 1
    add_occasion(0, 6, S2 - 448, 8'b0000_0001, 8, 0);  // ends one before the check
    add_occasion(0, 6, S2, 8'b1000_0000, 9, 0);  // arms one after slip 2
    add_occasion(0, 6, S2 + 2000, 8'b0000_0010, 5, S1 + 40000);
    add_occasion(3, 4, S2 + 3000, 8'b0000_0001, 10, 0);
    add_occasion(0, 6, S2 + 7000, 8'b0001_0010, 11, 0);
    add_occasion(0, 6, S2 + 8000, 8'b0100_0000, 12, 0);
    add_occasion(0, 6, S2 + 8700, 8'b0100_0000, 0, S2 + 5000);  // open at slip 5
    add_occasion(0, 6, S2 + 10000, 8'b0001_0000, 13, 0);
    add_occasion(0, 6, S2 + 11000, 8'b0000_0100, 14, 0);  // closed before slip 6
    add_occasion(0, 6, S2 + 15002, 8'b0000_1000, 15, 0);  // arms two after slip 7
    add_slip(2, S1 + 20000);
    add_slip(4, S1 + 35000);
    add_slip(7, S2 - 1);
    add_slip(5, S2);
    add_slip(0, S2 + 9000);
    add_slip(6, S2 + 9000);
    add_slip(2, S2 + 13000);
    add_slip(4, S2 + 15000);

    // every stream slips at once with fifteen windows to mark
    for (int i = 0; i < 14; i++) add_occasion(0, 6, S3 + 500 * i, 8'hff, i, S3 - 1000);
    add_occasion(0, 6, S3 + 7900, 8'hff, 14, S3 - 1000);
    for (int k = 0; k < 8; k++) add_slip(k, S3 + 8000);

    // late slips realigned at their own round, one followed by an early
    // slip in the next round, and a later slip counted from the next check
    add_occasion(0, 6, S4 + 20000, 8'b0000_0010, 12, S4);  // before late slip 16
    add_occasion(0, 6, S5 + 3500, 8'b0000_0010, 13, S4);  // after it, on a round of its own
    add_occasion(0, 6, S5 + 12000, 8'b0000_0010, 14, S4);
    add_occasion(0, 6, S5 + 60000, 8'b0000_0010, 15, S4);  // ends before the next check
    add_occasion(0, 6, S6 + 1000, 8'b0000_0010, 1, S6 - 2000);  // before slip 19
    add_occasion(0, 6, S5 - 5000, 8'b0000_1000, 2, S4);  // before late slip 17
    add_occasion(0, 6, S5 + 3000, 8'b0000_1000, 3, S4);  // after the early slip behind it
    add_occasion(0, 6, S6 + 2000, 8'b0000_1000, 4, S6 - 2000);  // realigned again
    add_late_slip(1, S5);
    add_late_slip(3, S5);
    add_slip(3, S5 + 1);
    add_slip(1, S6 + 5000);

    // checks after a late realignment stay on slot starts, also after two
    // late slips in a row, and an early slip one round before a slot start
    // moves no check
    add_occasion(0, 6, S6 - 447, 8'b0000_0010, 5, S6 - 2000);  // ends at the check after slip 16
    add_occasion(0, 6, S7 - 447, 8'b0010_0000, 6, S7 - 2000);  // ends at the check after slip 21
    add_occasion(0, 6, S3 - 448, 8'b1000_0000, 15, S3 - 2000);  // ends one before the check after slip 2
    add_late_slip(5, S5);
    add_late_slip(5, S6);
    add_slip(5, S7 + 3000);

    // every stream slips late at one slot start, so the last streams wait
    // for their compare past the move of their check rounds, and streams
    // 0, 1, 4 and 5 slip early in the next round, 4 and 5 while their late
    // slips still wait
    add_occasion(0, 6, S8 - 447, 8'b1000_0000, 7, S8 - 2000);  // ends at the check
    add_occasion(0, 6, S9 - 697, 8'b1000_0000, 8, S8 - 2000);  // closed before the slips
    add_occasion(0, 6, S9 + 3000, 8'hff, 9, S8 - 2000);  // after the realignment
    for (int k = 0; k < 8; k++) add_late_slip(k, S9);
    add_occasion(0, 6, S10 - 448, 8'b0001_0000, 10, S10 - 2000);  // ends one before the check
    add_occasion(0, 6, S11 - 697, 8'b0001_0000, 11, S10 - 2000);  // closed before the slips
    for (int k = 0; k < 8; k++) add_late_slip(k, S11);
    add_slip(0, S11 + 1);
    add_slip(1, S11 + 1);
    add_slip(4, S11 + 1);
    add_slip(5, S11 + 1);

    // streams 6 and 7 take their lanes in the last clock of a round, so the
    // pulse of an early slip in the round after their late slip comes in the
    // clock that captures the late one
    add_planned(S12 - 448, 8'b0100_0000, 2, S12 - 3000, 0);  // ends one before the check
    add_planned(S12 + 20000, 8'b0011_1111, 4, S12 - 3000, 0);
    add_planned(S13 - 697, 8'b1000_0000, 0, S12 - 3000, 1);  // closed before the slips
    add_planned(S13 - 100, 8'b1000_0000, 3, S12 - 3000, 1);  // open at the slips
    add_planned(S14 - 1000, 8'b0100_0000, 5, S12 - 3000, 1);  // early sample held
    add_planned(S14 + 3000, 8'b1100_0000, 6, S14, 0);  // realigned
    add_late_slip(6, S13);
    add_late_slip(7, S13);
    add_slip(6, S13 + 1);
    add_slip(7, S13 + 1);

    // every stream slips late and streams 0 to 5 early in the next round,
    // so stream 7 is compared last
    add_planned(S15 - 448, 8'b0010_0000, 9, S15 - 3000, 0);  // ends one before the check
    add_planned(S15 + 1000, 8'b0100_0000, 11, S15 - 3000, 1);
    add_planned(S15 + 20000, 8'b0011_1111, 12, S15 - 3000, 1);
    add_planned(S16 - 697, 8'b1000_0000, 8, S15 - 3000, 1);  // closed before the slips
    add_planned(S16 + 1, 8'b0001_0000, 13, S15 - 3000, 1);  // arms at the early slips
    add_planned(S16 + 3000, 8'b0000_0001, 14, S15 - 3000, 1);  // early sample held
    for (int k = 0; k < 8; k++) add_late_slip(k, S16);
    for (int k = 0; k < 6; k++) add_slip(k, S16 + 1);

    // streams 0 to 5, realigned at the slot start, slip early again in the
    // round after it while the late slips of streams 6 and 7 wait
    add_planned(S16 + 1000, 8'b1000_0000, 1, S15 + 30000, 1);  // after the previous slip
    add_planned(S17 - 697, 8'b1000_0000, 0, S15 + 30000, 1);  // closed before the slips
    add_planned(S17 + 1, 8'b0010_0000, 4, S15 + 30000, 1);  // arms at the early slips
    add_planned(S17 + 3000, 8'b1100_0000, 2, S15 + 30000, 0);  // realigned
    add_planned(S17 + 4000, 8'b0000_0001, 3, S15 + 30000, 1);  // early sample held
    add_late_slip(6, S17);
    add_late_slip(7, S17);
    for (int k = 0; k < 6; k++) add_slip(k, S17 + 1);

    // every stream slips late and then early in the next round
    add_planned(S18 - 447, 8'b1000_0000, 10, S18 - 3000, 1);  // ends at the check
    add_planned(S18 + 1000, 8'b0000_1000, 13, S18 - 3000, 1);
    add_planned(S19 - 697, 8'b1000_0000, 8, S18 - 3000, 1);  // closed before the slips
    add_planned(S19 + 1, 8'b0000_0001, 11, S18 - 3000, 1);  // arms at the early slips
    add_planned(S20 + 2000, 8'hff, 12, S19 + 5000, 0);  // realigned
    for (int k = 0; k < 8; k++) add_late_slip(k, S19);
    for (int k = 0; k < 8; k++) add_slip(k, S19 + 1);
    n_rounds = S20 + 4000;

    // no arm inside another window
    for (int o = 0; o < occ_n; o++)
    for (int p = o + 1; p < occ_n; p++)
    if (occ_arm[p] <= occ_last[o] && occ_arm[o] <= occ_last[p])
      $fatal(1, "occasions %0d and %0d arm in one window", o, p);
    expect_marks();
    foreach (good_cases[i]) begin
      if (occ_expect_bad[good_cases[i]]) $fatal(1, "occasion %0d is not good", good_cases[i]);
    end
    foreach (bad_cases[i]) begin
      if (!occ_expect_bad[bad_cases[i]]) $fatal(1, "occasion %0d is not bad", bad_cases[i]);
    end
    for (int o = 20; o < 35; o++)
    if (!occ_expect_bad[o]) $fatal(1, "occasion %0d is not bad", o);
    foreach (late_good[i]) begin
      if (occ_expect_bad[late_good[i]]) $fatal(1, "occasion %0d is not good", late_good[i]);
    end
    foreach (late_bad[i]) begin
      if (!occ_expect_bad[late_bad[i]]) $fatal(1, "occasion %0d is not bad", late_bad[i]);
    end
    foreach (realign_good[i]) begin
      if (occ_expect_bad[realign_good[i]]) $fatal(1, "occasion %0d is not good", realign_good[i]);
    end
    foreach (realign_bad[i]) begin
      if (!occ_expect_bad[realign_bad[i]]) $fatal(1, "occasion %0d is not bad", realign_bad[i]);
    end
    foreach (every_late_good[i]) begin
      if (occ_expect_bad[every_late_good[i]])
        $fatal(1, "occasion %0d is not good", every_late_good[i]);
    end
    foreach (every_late_bad[i]) begin
      if (!occ_expect_bad[every_late_bad[i]])
        $fatal(1, "occasion %0d is not bad", every_late_bad[i]);
    end
    foreach (planned[i]) begin
      if (occ_expect_bad[planned[i]] != planned_bad[i])
        $fatal(1, "occasion %0d is not %s", planned[i], planned_bad[i] ? "bad" : "good");
    end

    for (int t = 0; t < 16; t++) tag_owner[t] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    watchdog = 0;
    while (cyc < 4 * n_rounds + 8) begin
      @(posedge clk);
      watchdog++;
      if (watchdog > 4 * n_rounds + 1000) begin
        $error("watchdog");
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (!bx_idle) begin
      $error("not idle at the end");
      errors++;
    end
    for (int o = 0; o < occ_n; o++) begin
      compares++;
      if (occ_bad_seen[o] != 0) marked++;
      if ((occ_bad_seen[o] != 0) != occ_expect_bad[o]) begin
        $error("occasion %0d tag %0d arm %0d end %0d mask %b: %0d marks, expected %s", o,
               occ_tag[o], occ_arm[o], occ_end[o], occ_mask[o][7:0], occ_bad_seen[o],
               occ_expect_bad[o] ? "bad" : "good");
        errors++;
      end
    end
    $display("%0d slip marks held for a damage mark, %0d for an arm read, %0d dropped at an arm",
             blocked_marks, arm_waits, arm_kills);
    if (blocked_marks == 0 || arm_waits == 0 || arm_kills == 0) begin
      $error("the schedule missed a mark collision");
      errors++;
    end
    $display("%0d occasions compared, %0d marked bad, %0d errors", compares, marked, errors);
    if (errors == 0 && compares > 0 && marked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
