`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_tm;

  localparam int PERIOD = 245760;
  localparam longint WRAP = 64'd1258291200;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic        slot_strobe = 0;
  logic [ 9:0] slot_sfn = 0;
  logic [ 4:0] slot_num = 0;
  logic        tm_locked, tm_strobe, tm_jump, tm_round, ev_strobe_err;
  logic [ 1:0] tm_phase;
  logic [31:0] tm_count;
  logic [ 9:0] tm_sfn;
  logic [ 4:0] tm_slot;
  logic [15:0] tm_sample;
  logic [20:0] tm_fsample;
  logic        arm_valid = 0;
  logic        arm_ready;
  logic [ 3:0] arm_tag = 0;
  logic [31:0] arm_time = 0;
  logic        arm_fire, cancel_valid;
  logic [ 3:0] arm_fire_tag, cancel_tag, cancel_reason;

  ipr_slot_timer dut (.*);

  int errors = 0;
  int checks = 0;
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // expected time base: set at each strobe's realignment
  longint exp_base = -1;
  longint exp_start = 0;
  longint last_round = -100;
  logic [31:0] prev_count;
  bit count_seen = 1'b0;
  int strobes = 0, jumps = 0, strobe_errs = 0;
  int fires[16];
  int cancels[16];
  int cancel_why[16];
  longint fire_cycle[16];

  function automatic longint slot_count(int sfn, int slot);
    return longint'(sfn) * 1228800 + longint'(slot) * 61440;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (tm_round) begin
        if (cyc - last_round < 4) begin
          $error("round of %0d cycles", cyc - last_round);
          errors++;
        end
        last_round = cyc;
        if (exp_base >= 0) begin
          longint k, want, label;
          k = (cyc - exp_start) / 4;
          want = (exp_base + k) % WRAP;
          label = longint'(tm_sfn) * 1228800 + tm_fsample;
          checks++;
          if (label !== want || tm_fsample !== tm_slot * 61440 + tm_sample || tm_phase !== 0) begin
            $error("cycle %0d frame position %0d expected %0d (sfn %0d slot %0d sample %0d)", cyc,
                   label, want, tm_sfn, tm_slot, tm_sample);
            errors++;
          end
        end
        // the count itself runs on by one a round through strobes and jumps
        if (count_seen && tm_count !== prev_count + 32'd1) begin
          $error("cycle %0d count %0d after %0d", cyc, tm_count, prev_count);
          errors++;
        end
        prev_count = tm_count;
        count_seen = 1'b1;
      end
      if (tm_strobe) strobes++;
      if (tm_jump) jumps++;
      if (ev_strobe_err) strobe_errs++;
      if (arm_fire) begin
        fires[arm_fire_tag]++;
        fire_cycle[arm_fire_tag] = cyc;
        if (!tm_round) begin
          $error("arm_fire outside the first cycle of a round");
          errors++;
        end
      end
      if (cancel_valid) begin
        cancels[cancel_tag]++;
        cancel_why[cancel_tag] = cancel_reason;
      end
    end
  end

  // returns the cycle number in which the strobe is sampled
  task automatic strobe(int sfn, int slot, output longint sampled);
    slot_strobe <= 1;
    slot_sfn <= sfn;
    slot_num <= slot;
    @(posedge clk);
    sampled = cyc;
    slot_strobe <= 0;
  endtask

  task automatic expect_realign(longint s_cycle, int sfn, int slot);
    // the strobe is sampled in cycle s_cycle, sample 0 is consumed 64 clocks later
    exp_base  = -1;
    wait (cyc == s_cycle + 64);
    exp_start = s_cycle + 64;
    exp_base  = slot_count(sfn, slot);
  endtask

  task automatic push(int tag, longint t);
    arm_valid <= 1;
    arm_tag <= tag;
    arm_time <= t[31:0];
    @(posedge clk);
    while (!arm_ready) @(posedge clk);
    arm_valid <= 0;
  endtask

  task automatic check(bit cond, string what);
    checks++;
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  initial begin
    longint s0, s1, cbase;
    for (int i = 0; i < 16; i++) begin
      fires[i] = 0;
      cancels[i] = 0;
      cancel_why[i] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (37) @(posedge clk);

    // lock
    strobe(5, 19, s0);
    expect_realign(s0, 5, 19);
    repeat (2) @(posedge clk);
    check(tm_locked && strobes == 1 && jumps == 0, "lock at the first strobe");

    // the count is free running, so arm times are taken from the count of
    // sample 0 of the locked slot
    cbase = longint'(tm_count) - longint'(tm_sample);

    // arm one occasion, one already late, two for the jump
    push(1, cbase + 300);
    push(2, cbase + 20);
    push(3, cbase + 61440 + 10);
    push(4, cbase + 2 * 61440 + 500);
    repeat (1400) @(posedge clk);
    check(fires[1] == 1 && cancels[1] == 0, "occasion 1 fired");
    check(fire_cycle[1] == s0 + 64 + 4 * 300, "occasion 1 fired at its count");
    check(cancels[2] == 1 && cancel_why[2] == `IPR_RR_LATE && fires[2] == 0, "occasion 2 late");

    // on period, successor
    wait (cyc == s0 + PERIOD);
    strobe(6, 0, s1);
    check(s1 == s0 + PERIOD, "strobe on period");
    expect_realign(s1, 6, 0);
    repeat (4) @(posedge clk);
    check(strobes == 2 && jumps == 0 && strobe_errs == 0, "successor strobe");
    repeat (60) @(posedge clk);
    check(fires[3] == 1, "occasion 3 fired after the strobe");

    // on period, new sfn: time jump cancels occasion 4
    wait (cyc == s0 + 2 * PERIOD);
    strobe(100, 3, s1);
    expect_realign(s1, 100, 3);
    repeat (30) @(posedge clk);
    check(jumps == 1 && strobe_errs == 0 && tm_locked, "sfn jump");
    check(cancels[4] == 1 && cancel_why[4] == `IPR_RR_TIMEJUMP && fires[4] == 0,
          "occasion 4 cancelled at the jump");

    // off period by six clocks
    push(5, cbase + 3 * 61440 + 1000);
    wait (cyc == s0 + 3 * PERIOD + 6);
    strobe(100, 4, s1);
    @(posedge clk);
    check(!tm_locked, "unlocked while realigning");
    expect_realign(s1, 100, 4);
    repeat (30) @(posedge clk);
    check(jumps == 2 && strobe_errs == 1 && tm_locked, "off-period strobe");
    check(cancels[5] == 1 && cancel_why[5] == `IPR_RR_TIMEJUMP, "occasion 5 cancelled");

    // free run across the next slot boundary without a strobe
    repeat (PERIOD + 200) @(posedge clk);
    check(tm_slot == 5 && tm_sfn == 100, "free-running slot advance");

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 10) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * 5 * PERIOD);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
