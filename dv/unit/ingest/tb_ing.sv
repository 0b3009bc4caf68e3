`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_ing;

  localparam int PERIOD = 245760;
  localparam int NSLOT = 5;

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

  logic [255:0] s_axis_rx_tdata;
  logic [7:0] s_axis_rx_tuser, s_axis_rx_tvalid, s_axis_rx_tready;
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

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int errors = 0, compares = 0;
  longint s0;
  int skew[8];
  longint due[8];
  int nidx[8];
  int slot_k[8];
  int extra[8];
  int errs_seen[8], slips_seen[8];
  int bad_last_slot[8];
  bit reset_done = 0;
  bit first_cycle_checked = 0;

  // sample value: stream, slot and index
  function automatic logic [31:0] value(int s, int k, int n);
    return {s[3:0], k[3:0], 8'h5a} ^ (n * 32'h9e3779b1);
  endfunction

  // count of sample n of slot k: the first strobe announces sfn 2 slot 0
  function automatic longint count_of(int k, int n);
    return longint'(2) * 1228800 + longint'(k) * 61440 + n;
  endfunction

  // streams: sample n of slot k due at strobe + 4n + skew + jitter
  always @(posedge clk) begin
    for (int s = 0; s < 8; s++) begin
      s_axis_rx_tvalid[s] <= 0;
      s_axis_rx_tuser[s]  <= 0;
      if (s0 > 0 && slot_k[s] <= NSLOT && cyc >= due[s]) begin
        int k, n, jit;
        bit junk;
        k = slot_k[s];
        n = nidx[s];
        junk = 0;
        // overflow: stream 2 inserts 20 extra samples in slot 2
        if (s == 2 && k == 2 && n == 30000 && extra[s] < 20) begin
          junk = 1;
          extra[s]++;
        end
        s_axis_rx_tvalid[s] <= 1;
        s_axis_rx_tdata[32*s+:32] <= junk ? 32'hdeadbeef : value(s, k, n);
        // slip: stream 5 marks sample 1 of slot 2
        s_axis_rx_tuser[s] <= !junk && ((s == 5 && k == 2) ? n == 1 : n == 0);
        if (!junk) begin
          n++;
          if (n == 61440) begin
            n = 0;
            k++;
          end
          nidx[s] = n;
          slot_k[s] = k;
        end
        jit = skew[s] + ((n / 500) % 2 ? 3 : -3);
        due[s] = s0 + longint'(k) * PERIOD + 4 * n + jit;
        // gap: stream 1 pauses for 100 clocks in slot 2
        if (s == 1 && k == 2 && n >= 20000) due[s] += 100;
        if (junk || (s == 2 && extra[s] > 0 && extra[s] < 20)) due[s] = cyc + 1;
      end
    end
  end

  // the reset rule of the AXI4-Stream inputs
  always @(posedge clk) begin
    if (s_axis_rx_tready !== {8{rst_n}}) begin
      $error("tready %b with rst_n %b", s_axis_rx_tready, rst_n);
      errors++;
    end
  end

  // the count runs free, so lanes are placed through the timer's labels
  longint label_offset = 0;
  always @(posedge clk) begin
    if (rst_n && tm_round) label_offset <= longint'(tm_sfn) * 1228800 + tm_fsample - longint'(tm_count);
  end

  // lanes against the streams' values
  always @(posedge clk) begin
    if (rst_n && ing_valid) begin
      for (int l = 0; l < 2; l++) begin
        int s;
        longint rel, k, n;
        s = 2 * ing_phase + l;
        rel = longint'(ing_time) + label_offset - count_of(0, 0);
        k = rel / 61440;
        n = rel % 61440;
        // stream 5 starts slot 2 one sample late, so its flagged sample 1 is
        // taken at sample 0 and its next flag arrives one round early
        if (s == 5 && k == 2 && (n == 0 || n == 61439) && !ing_bad[l]) begin
          $error("stream 5 slot 2 sample %0d not damaged at its slip", n);
          errors++;
        end
        if (!ing_bad[l]) begin
          compares++;
          if (ing_data[32*l+:32] !== value(s, k, (s == 5 && k == 2) ? n + 1 : n)) begin
            $error("stream %0d slot %0d sample %0d got %h expected %h", s, k, n, ing_data[32*l+:32],
                   value(s, k, (s == 5 && k == 2) ? n + 1 : n));
            errors++;
          end
        end else if (s == 5 && k == 2 && n != 0 && n != 61439) begin
          $error("stream 5 slot 2 sample %0d damaged after the realignment", n);
          errors++;
        end else if (ing_data[32*l+:32] !== 0) begin
          $error("damaged sample with data");
          errors++;
        end
        if (k == NSLOT - 1 && ing_bad[l]) bad_last_slot[s]++;
      end
    end
    if (rst_n) begin
      for (int s = 0; s < 8; s++) begin
        errs_seen[s] += ev_stream_err[s];
        slips_seen[s] += ev_slip[s];
      end
    end
  end

  initial begin
    for (int s = 0; s < 8; s++) begin
      skew[s] = $urandom_range(0, 50) - 25;
      nidx[s] = 0;
      slot_k[s] = 0;
      extra[s] = 0;
      errs_seen[s] = 0;
      slips_seen[s] = 0;
      bad_last_slot[s] = 0;
    end
    s0 = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (100) @(posedge clk);

    // reset in mid-traffic of an unlocked block, with a sample in the first
    // cycle after it
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    s_axis_rx_tvalid <= 8'h01;
    @(posedge clk);
    s_axis_rx_tvalid <= 8'h00;
    if (s_axis_rx_tready[0] !== 1) begin
      $error("sample in the first cycle after reset not taken");
      errors++;
    end
    repeat (20) @(posedge clk);

    for (int k = 0; k < NSLOT; k++) begin
      slot_strobe <= 1;
      slot_sfn <= 2;
      slot_num <= k;
      @(posedge clk);
      if (k == 0) s0 = cyc;
      for (int s = 0; s < 8; s++) if (k == 0) due[s] = s0 + skew[s];
      slot_strobe <= 0;
      while (cyc < s0 + (k + 1) * PERIOD - 1) @(posedge clk);
    end
    repeat (400) @(posedge clk);

    for (int s = 0; s < 8; s++) begin
      int want_err, want_slip;
      want_err  = (s == 1 || s == 2) ? 1 : 0;
      want_slip = (s == 5) ? 2 : 0;
      if (errs_seen[s] != want_err || slips_seen[s] != want_slip || bad_last_slot[s] != 0) begin
        $error("stream %0d: %0d errors, %0d slips, %0d damaged in the last slot", s, errs_seen[s],
               slips_seen[s], bad_last_slot[s]);
        errors++;
      end
    end
    $display("%0d comparisons, %0d errors", compares, errors);
    if (errors == 0 && compares > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * (NSLOT + 2) * PERIOD);
    $error("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
