`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_ing_align;

  localparam int PERIOD = 245760;
  localparam int SLOT_N = 61440;
  localparam int NS = 8;
  localparam int KMIN = -2;
  localparam int KMAX = 8;
  localparam int SFN0 = 100;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic slot_strobe = 0;
  logic [9:0] slot_sfn = 0;
  logic [4:0] slot_num = 0;
  logic tm_locked, tm_strobe, tm_jump, tm_round, ev_strobe_err;
  logic [1:0] tm_phase;
  logic [31:0] tm_count;
  logic [9:0] tm_sfn;
  logic [4:0] tm_slot;
  logic [15:0] tm_sample;
  logic [20:0] tm_fsample;
  logic arm_ready, arm_fire, cancel_valid;
  logic [3:0] arm_fire_tag, cancel_tag, cancel_reason;

  logic [255:0] s_axis_rx_tdata = '0;
  logic [7:0] s_axis_rx_tuser = '0, s_axis_rx_tvalid = '0, s_axis_rx_tready;
  logic ing_valid;
  logic [1:0] ing_phase, ing_bad;
  logic [63:0] ing_data;
  logic [31:0] ing_time;
  logic [7:0] ev_stream_err, ev_slip;

  ipr_slot_timer u_tm (
      .clk(clk), .rst_n(rst_n), .slot_strobe(slot_strobe), .slot_sfn(slot_sfn),
      .slot_num(slot_num), .tm_locked(tm_locked), .tm_strobe(tm_strobe), .tm_jump(tm_jump),
      .tm_round(tm_round), .tm_phase(tm_phase), .tm_count(tm_count), .tm_sfn(tm_sfn),
      .tm_slot(tm_slot), .tm_sample(tm_sample), .tm_fsample(tm_fsample),
      .ev_strobe_err(ev_strobe_err), .arm_valid(1'b0), .arm_ready(arm_ready), .arm_tag(4'd0),
      .arm_time(32'd0), .arm_fire(arm_fire), .arm_fire_tag(arm_fire_tag),
      .cancel_valid(cancel_valid), .cancel_tag(cancel_tag), .cancel_reason(cancel_reason));

  wire soft_stop = 1'b0;
  ipr_stream_ingest dut (.*);

  // blocks at a rising edge see the index of the clock that ends there
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  string test;
  int errors = 0;
  int compares = 0;
  longint end_cycle;

  // strobe clock of every slot, also of slots before the first strobe
  longint slot_clock[KMIN:KMAX];
  bit strobe_on[KMIN:KMAX];

  function automatic int slot_len(int k);
    return int'((slot_clock[k+1] - slot_clock[k]) / 4);
  endfunction

  function automatic logic [31:0] value(int s, int k, int n);
    return {s[3:0], k[3:0], 8'ha5} ^ (n * 32'h9e3779b1);
  endfunction

  function automatic logic [31:0] junk(int s, int i);
    return 32'hdead0000 | (s << 8) | i;
  endfunction

  // stream settings
  int start_k[NS], start_n[NS];
  int skew[NS], jitter[NS];
  int ins_k[NS], ins_n[NS], ins_count[NS];
  int skip_k[NS], skip_n[NS];
  int noflag_k[NS];
  int force_k[NS];
  longint force_at[NS];

  // stream state
  int cur_k[NS], cur_n[NS], ins_left[NS], offset[NS];
  longint due[NS];
  bit run[NS];

  function automatic void stream_defaults(int s);
    start_k[s] = 0;
    start_n[s] = 0;
    skew[s] = 0;
    jitter[s] = 0;
    ins_k[s] = KMAX;
    ins_n[s] = 0;
    ins_count[s] = 0;
    skip_k[s] = KMAX;
    skip_n[s] = 0;
    noflag_k[s] = KMAX;
    force_k[s] = KMAX;
    force_at[s] = 0;
  endfunction

  function automatic longint nominal(int s);
    return slot_clock[cur_k[s]] + 4 * longint'(cur_n[s]);
  endfunction

  function automatic void step(int s);
    cur_n[s]++;
    if (cur_n[s] >= slot_len(cur_k[s])) begin
      cur_n[s] = 0;
      cur_k[s]++;
    end
    if (cur_k[s] == skip_k[s] && cur_n[s] == skip_n[s]) step(s);
  endfunction

  // next presentation, never earlier than one clock after the last one
  function automatic void plan_next(int s, longint last);
    longint t;
    if (cur_k[s] == ins_k[s] && cur_n[s] == ins_n[s] && ins_left[s] > 0) begin
      due[s] = last + 1;
      return;
    end
    if (jitter[s] > 0) begin
      offset[s] += int'($urandom_range(4, 0)) - 2;
      if (offset[s] > jitter[s]) offset[s] = jitter[s];
      if (offset[s] < -jitter[s]) offset[s] = -jitter[s];
    end
    t = nominal(s) + skew[s] + offset[s];
    if (cur_k[s] == force_k[s] && cur_n[s] == 0) t = force_at[s];
    if (t <= last) t = last + 1;
    due[s] = t;
  endfunction

  function automatic void stream_start(int s);
    cur_k[s] = start_k[s];
    cur_n[s] = start_n[s];
    ins_left[s] = ins_count[s];
    offset[s] = 0;
    run[s] = 1;
    plan_next(s, 0);
  endfunction

  // one sample a clock at most, held for one clock whether taken or not
  always @(posedge clk) begin
    longint now;
    now = cyc + 1;
    for (int s = 0; s < NS; s++) begin
      s_axis_rx_tvalid[s] <= 1'b0;
      s_axis_rx_tuser[s]  <= 1'b0;
      if (run[s] && due[s] == now && cur_k[s] < KMAX - 1) begin
        s_axis_rx_tvalid[s] <= 1'b1;
        if (cur_k[s] == ins_k[s] && cur_n[s] == ins_n[s] && ins_left[s] > 0) begin
          s_axis_rx_tdata[32*s+:32] <= junk(s, ins_left[s]);
          ins_left[s]--;
        end else begin
          s_axis_rx_tdata[32*s+:32] <= value(s, cur_k[s], cur_n[s]);
          s_axis_rx_tuser[s] <= (cur_n[s] == 0) && (cur_k[s] != noflag_k[s]);
          step(s);
        end
        plan_next(s, now);
      end
    end
  end

  // strobes, labelled SFN0 slot 0 for slot 0
  always @(posedge clk) begin
    longint now;
    now = cyc + 1;
    slot_strobe <= 1'b0;
    for (int k = 0; k < KMAX; k++) begin
      if (strobe_on[k] && slot_clock[k] == now) begin
        slot_strobe <= 1'b1;
        slot_sfn <= 10'(SFN0 + k / 20);
        slot_num <= 5'(k % 20);
      end
    end
  end

  // round labels, kept by count for the lanes that follow
  typedef struct {
    longint cycle;
    int k;
    int n;
    bit locked;
  } label_t;
  label_t label_of[16];
  label_t round_label;
  bit round_prev = 0;

  always @(posedge clk) begin
    if (rst_n && tm_round) begin
      label_t l;
      l.cycle = cyc;
      l.k = (int'(tm_sfn) - SFN0) * 20 + int'(tm_slot);
      l.n = int'(tm_sample);
      l.locked = tm_locked;
      label_of[tm_count[3:0]] <= l;
      round_label <= l;
      if (l.locked && l.n == 0 && l.k >= 0 && l.k < KMAX && cyc != slot_clock[l.k] + 64) begin
        $error("sample 0 of slot %0d consumed at clock %0d, strobe at %0d", l.k, cyc,
               slot_clock[l.k]);
        errors++;
      end
    end
    round_prev <= rst_n && tm_round;
  end

  // expected outcome of a lane: 0 don't care, 1 good with its value, 2 damaged
  localparam int ANY = 0;
  localparam int GOOD = 1;
  localparam int BAD = 2;

  function automatic int expect_lane(int s, label_t l);
    if (test == "ing_first_slot") begin
      return l.locked ? GOOD : BAD;
    end
    if (!l.locked || l.k < 1) return ANY;
    if (l.k == 1) begin
      if (l.n < ins_n[s] && ins_k[s] == 1) return GOOD;
      if (l.n < skip_n[s] && skip_k[s] == 1) return GOOD;
      if (ins_k[s] != 1 && skip_k[s] != 1) return GOOD;
      if (skip_k[s] == 1 && l.n == SLOT_N - 1) return BAD;
      return ANY;
    end
    if (l.k == 2) begin
      if (noflag_k[s] == 2) return BAD;
      if (force_k[s] == 2 && force_at[s] > slot_clock[2] + 63) return BAD;
      if (ins_k[s] == 1 && l.n == 0) return BAD;
      return GOOD;
    end
    return GOOD;
  endfunction

  // lanes against the plan
  always @(posedge clk) begin
    if (rst_n && ing_valid) begin
      label_t l;
      l = label_of[ing_time[3:0]];
      if (cyc - l.cycle < 2 || cyc - l.cycle > 5) begin
        $error("lane at clock %0d has no round behind it", cyc);
        errors++;
      end
      for (int i = 0; i < 2; i++) begin
        int s, want;
        s = 2 * ing_phase + i;
        want = expect_lane(s, l);
        if (want == GOOD) begin
          compares++;
          if (ing_bad[i] !== 1'b0 || ing_data[32*i+:32] !== value(s, l.k, l.n)) begin
            if (errors < 20)
              $error("stream %0d slot %0d sample %0d: bad %b data %h, expected good %h", s, l.k,
                     l.n, ing_bad[i], ing_data[32*i+:32], value(s, l.k, l.n));
            errors++;
          end
        end else if (want == BAD) begin
          compares++;
          if (ing_bad[i] !== 1'b1 || ing_data[32*i+:32] !== 32'd0) begin
            if (errors < 20)
              $error("stream %0d slot %0d sample %0d: bad %b data %h, expected damaged", s, l.k,
                     l.n, ing_bad[i], ing_data[32*i+:32]);
            errors++;
          end
        end
      end
    end
  end

  // events, each placed at the round that raised it
  int slips[NS], errs[NS];
  int slip_k[NS], slip_n[NS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NS; s++) begin
        if (ev_slip[s] || ev_stream_err[s]) begin
          if (!round_prev) begin
            $error("stream %0d event at clock %0d, not after a round", s, cyc);
            errors++;
          end
          if (!round_label.locked) begin
            $error("stream %0d event while unlocked", s);
            errors++;
          end
        end
        if (ev_slip[s]) begin
          slips[s]++;
          slip_k[s] = round_label.k;
          slip_n[s] = round_label.n;
        end
        if (ev_stream_err[s]) errs[s]++;
      end
    end
  end

  // the buffer never fills while a held sample waits for the strobe
  int fill_max[NS];
  generate
    for (genvar g = 0; g < NS; g++) begin : g_fill
      always @(posedge clk) begin
        if (rst_n && !tm_locked) begin
          automatic int f = int'(6'(dut.g_stream[g].u_stream.wr_ptr_reg -
                                    dut.g_stream[g].u_stream.rd_ptr_reg));
          if (f > fill_max[g]) fill_max[g] = f;
        end
      end
    end
  endgenerate

  function automatic void want_events(int s, int n_slip, int k, int n);
    if (slips[s] != n_slip || errs[s] != 0) begin
      $error("stream %0d: %0d slips, %0d stream errors, expected %0d slips", s, slips[s], errs[s],
             n_slip);
      errors++;
    end else if (n_slip > 0 && (slip_k[s] != k || slip_n[s] != n)) begin
      $error("stream %0d slipped at slot %0d sample %0d, expected slot %0d sample %0d", s,
             slip_k[s], slip_n[s], k, n);
      errors++;
    end
  endfunction

  // first slot after a reset: sample 0 from 32 clocks early to 32 late, streams
  // running long before the strobe, a reset just before a strobe, and a strobe
  // off its period
  task automatic first_slot();
    longint base;
    base = 2 * longint'(PERIOD) + 5000;
    for (int k = KMIN; k <= KMAX; k++) begin
      slot_clock[k] = base + longint'(k) * PERIOD;
      strobe_on[k] = k >= 0;
    end
    slot_clock[5] -= 6000;
    slot_clock[6] -= 6000;
    slot_clock[7] -= 6000;
    slot_clock[8] -= 6000;
    skew[1] = -8;
    skew[2] = 8;
    skew[3] = -32;
    skew[4] = 32;
    start_k[5] = -1;
    start_n[5] = SLOT_N - 2000;
    jitter[5] = 16;
    start_k[6] = -2;
    jitter[6] = 16;
    start_k[7] = -1;
    start_n[7] = SLOT_N - 2000;
    skew[7] = -20;
    jitter[7] = 12;
    end_cycle = slot_clock[6] + 4 * 3000;

    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    wait (cyc == slot_clock[3] - 116);
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    wait (cyc == end_cycle);

    for (int s = 0; s < NS; s++) begin
      want_events(s, 0, 0, 0);
      if (fill_max[s] > 29) begin
        $error("stream %0d filled to %0d while unlocked", s, fill_max[s]);
        errors++;
      end
    end
  endtask

  // late first-of-slot samples at the start of slot 2
  task automatic late_slip();
    for (int k = KMIN; k <= KMAX; k++) begin
      slot_clock[k] = 5000 + longint'(k) * PERIOD;
      strobe_on[k] = k >= 0;
    end
    for (int s = 0; s < NS; s++) begin
      jitter[s] = 16;
      skew[s] = int'($urandom_range(16, 0)) - 8;
    end
    // late by 3, 8, 1 and 12 places, the one of stream 2 written in the clock before the round
    ins_k[1] = 1;
    ins_n[1] = SLOT_N - 6000;
    ins_count[1] = 3;
    ins_k[2] = 1;
    ins_n[2] = SLOT_N - 6000;
    ins_count[2] = 8;
    force_k[2] = 2;
    force_at[2] = slot_clock[2] + 63;
    jitter[2] = 0;
    skew[2] = 0;
    ins_k[3] = 1;
    ins_n[3] = SLOT_N - 400;
    ins_count[3] = 1;
    ins_k[7] = 1;
    ins_n[7] = SLOT_N - 6000;
    ins_count[7] = 12;
    jitter[7] = 0;
    skew[7] = 0;
    // no flag in the buffer, with none sent or one written in the round's first clock
    noflag_k[4] = 2;
    ins_k[5] = 1;
    ins_n[5] = SLOT_N - 6000;
    ins_count[5] = 8;
    force_k[5] = 2;
    force_at[5] = slot_clock[2] + 64;
    jitter[5] = 0;
    skew[5] = 0;
    // an early one
    skip_k[6] = 1;
    skip_n[6] = SLOT_N - 6000;
    end_cycle = slot_clock[3] + 4 * 3000;

    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    wait (cyc == end_cycle);

    want_events(0, 0, 0, 0);
    for (int s = 1; s < 6; s++) want_events(s, 1, 2, 0);
    want_events(6, 1, 1, SLOT_N - 1);
    want_events(7, 1, 2, 0);
  endtask

  initial begin
    if (!$value$plusargs("IPR_TEST=%s", test)) test = "ing_first_slot";
    for (int s = 0; s < NS; s++) begin
      stream_defaults(s);
      slips[s] = 0;
      errs[s] = 0;
      fill_max[s] = 0;
      run[s] = 0;
    end
    end_cycle = 64'h7fffffffffffffff;
    fork
      begin
        if (test == "ing_first_slot") first_slot();
        else if (test == "ing_late_slip") late_slip();
        else begin
          $error("unknown test %s", test);
          errors++;
        end
      end
      begin
        // streams start once the plan is set
        @(posedge clk);
        for (int s = 0; s < NS; s++) stream_start(s);
      end
    join

    $display("%s: %0d lane checks, %0d errors", test, compares, errors);
    if (errors == 0 && compares > 500000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * 12 * longint'(PERIOD));
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
