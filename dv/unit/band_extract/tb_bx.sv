`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_bx #(
    parameter bit DAMAGE = 0
);

  import "DPI-C" function void bx_ref_clear();
  import "DPI-C" function void bx_ref_put(input int stream, input int n, input int iq);
  import "DPI-C" function int bx_ref_run(input int mode, input int nco, input int kept);
  import "DPI-C" function int bx_ref_get(input int stream, input int index);

  localparam int CXW = `IPR_CX_W;
  localparam int MAX_ROUNDS = 60000;
  localparam int MAX_OCC = 16;
  localparam real PI = 3.14159265358979;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic                  ing_valid;
  logic [           1:0] ing_phase;
  logic [          63:0] ing_data;
  logic [           1:0] ing_bad;
  logic [          31:0] ing_time;
  logic [           7:0] ing_slip = '0;
  logic                  arm_fire;
  logic [           3:0] arm_tag;
  logic [           3:0] ctx_rd_tag;
  logic [     CXW-1:0] ctx_rd_hdr;
  logic                  bad_set;
  logic [           3:0] bad_tag;
  logic [           1:0] bx_valid;
  logic [           5:0] bx_stream;
  logic [          63:0] bx_data;
  logic [          39:0] bx_index;
  logic [           3:0] bx_tag;
  logic                  bx_idle;

  ipr_band_extract dut (.*);

  // context table stub
  logic [CXW-1:0] ctx_mem[16];
  always @(posedge clk) ctx_rd_hdr <= ctx_mem[ctx_rd_tag];

  // schedule
  int unsigned smp[MAX_ROUNDS][8];
  bit smp_bad[MAX_ROUNDS][8];
  int n_rounds;
  int occ_n;
  int occ_arm[MAX_OCC];
  int occ_mode[MAX_OCC];
  int occ_kept[MAX_OCC];
  int occ_mask[MAX_OCC];
  int occ_tone[MAX_OCC];
  real occ_freq[MAX_OCC][8];
  bit occ_expect_bad[MAX_OCC];
  int expv[longint];
  int gotv[longint];
  int tag_occ[16];
  int occ_bad_seen[MAX_OCC];

  int errors = 0;
  int compares = 0;
  int measures = 0;

  function automatic int decim(int mode);
    return mode == 0 ? 1 : mode == 1 ? 2 : mode == 2 ? 3 : 12;
  endfunction
  function automatic int lead(int mode);
    return mode <= 1 ? 256 : 2048;
  endfunction
  function automatic int support(int mode);
    return mode <= 1 ? 128 : 1024;
  endfunction
  function automatic longint key(int occ, int s, int idx);
    return (longint'(occ * 8 + s) << 24) | longint'(idx);
  endfunction

  function automatic int unsigned pack(int i, int q);
    return {q[15:0], i[15:0]};
  endfunction

  function automatic int clip16(int v);
    return v > 32767 ? 32767 : v < -32768 ? -32768 : v;
  endfunction

  // one occasion: inputs from its arm point, the model's outputs stored
  task automatic add_occasion(int mode, int tone, int fft_log2, int gap, bit inject_bad,
                              bit bad_unmasked);
    int o = occ_n;
    int d = decim(mode);
    int a = lead(mode);
    int kept = 1 << fft_log2;
    int span = a + kept * d + support(mode);
    int arm = n_rounds + gap;
    int nco = tone ? 0 : $urandom;
    int mask = tone ? 8'hff : ($urandom_range(1, 255));
    int bad_round = -1, bad_stream = -1;
    logic [CXW-1:0] hdr = '0;
    occ_n++;
    occ_arm[o] = arm;
    occ_mode[o] = mode;
    occ_kept[o] = kept;
    occ_mask[o] = mask;
    occ_tone[o] = tone;
    occ_expect_bad[o] = 0;
    if (inject_bad) begin
      bad_round = arm + $urandom_range(0, span - 1);
      bad_stream = 0;
      for (int s = 0; s < 8; s++) if (bad_unmasked ? !mask[s] : mask[s]) bad_stream = s;
      if (bad_unmasked && mask == 255) begin
        mask = 127;
        occ_mask[o] = mask;
        bad_stream = 7;
      end
      occ_expect_bad[o] = !bad_unmasked;
    end
    hdr[`IPR_CX_DEC] = mode;
    hdr[`IPR_CX_NCO] = nco;
    hdr[`IPR_CX_SMASK] = mask;
    hdr[`IPR_CX_NREP] = 1;
    hdr[`IPR_CX_FFT_LOG2] = fft_log2;
    hdr[`IPR_CX_ARM_T] = arm;
    hdr[`IPR_CX_SEQ_T] = arm + a;
    ctx_mem[o % 16] = hdr;
    // junk before the arm point
    for (int r = n_rounds; r < arm; r++)
      for (int s = 0; s < 8; s++) begin
        smp[r][s] = $urandom;
        smp_bad[r][s] = 0;
      end
    bx_ref_clear();
    for (int n = 0; n < span; n++) begin
      int r = arm + n;
      for (int s = 0; s < 8; s++) begin
        int i, q;
        if (tone) begin
          real f = occ_freq[o][s];
          i = clip16($rtoi($floor(16000.0 * $cos(2.0 * PI * f * n) + 0.5)));
          q = clip16($rtoi($floor(16000.0 * $sin(2.0 * PI * f * n) + 0.5)));
        end else if ((n / 97) % 5 == 3) begin
          // full scale and clipped segments
          i = ($urandom_range(0, 1)) ? 32767 : -32768;
          q = ($urandom_range(0, 1)) ? 32767 : -32768;
        end else begin
          i = $urandom_range(0, 65535) - 32768;
          q = $urandom_range(0, 65535) - 32768;
        end
        smp[r][s] = pack(i, q);
        smp_bad[r][s] = (r == bad_round) && (s == bad_stream);
        if (smp_bad[r][s]) smp[r][s] = 0;
        bx_ref_put(s, n, smp[r][s]);
      end
    end
    n_rounds = arm + span;
    if (bx_ref_run(mode, nco, kept) != 0) $fatal(1, "model failed");
    for (int s = 0; s < 8; s++)
      if (mask[s]) for (int k = 0; k < kept; k++) expv[key(o, s, k)] = bx_ref_get(s, k);
  endtask

  // tones: four in the passband, four that alias into it
  task automatic set_tones(int o, int mode);
    int d = decim(mode);
    real pb_edge = 0.425 / d;
    real pass[4] = '{0.1, -0.5, 0.8, -1.0};
    real stop[4] = '{1.0, -0.6, 0.3, -0.05};
    for (int s = 0; s < 4; s++) occ_freq[o][s] = pass[s] * pb_edge;
    for (int s = 0; s < 4; s++) begin
      if (d == 1) occ_freq[o][s+4] = pass[s] * pb_edge * 0.7;
      else if (d == 12 && s == 2) occ_freq[o][s+4] = (3.0 + 0.2) / d;
      else if (d == 12 && s == 3) occ_freq[o][s+4] = -(6.0 - 0.3) / d;
      else if (stop[s] > 0) occ_freq[o][s+4] = (1.0 - stop[s] * 0.425) / d;
      else occ_freq[o][s+4] = -(1.0 + stop[s] * 0.425) / d;
    end
  endtask

  // drive: arm_fire in the first cycle of a round, lanes two cycles later
  int cyc = 0;
  always @(posedge clk) begin
    int r, p, rl;
    if (rst_n) cyc <= cyc + 1;
    r  = cyc / 4;
    p  = cyc % 4;
    arm_fire <= 0;
    ing_valid <= 0;
    if (rst_n) begin
      if (p == 3) begin
        for (int o = 0; o < occ_n; o++)
          if (occ_arm[o] == r + 1) begin
            arm_fire <= 1;
            arm_tag  <= o % 16;
            tag_occ[o%16] = o;
          end
      end
      rl = (cyc - 1) / 4;
      if (cyc >= 1 && rl < n_rounds) begin
        int ph;
        ph = (cyc - 1) % 4;
        ing_valid <= 1;
        ing_phase <= ph;
        ing_time <= rl;
        ing_data <= {smp[rl][2*ph+1], smp[rl][2*ph]};
        ing_bad <= {smp_bad[rl][2*ph+1], smp_bad[rl][2*ph]};
      end
    end
  end

  // compare every output with the model
  always @(posedge clk) begin
    if (rst_n) begin
      if (bad_set) occ_bad_seen[tag_occ[bad_tag]]++;
      for (int k = 0; k < 2; k++) begin
        if (bx_valid[k]) begin
          int o, s, idx;
          longint kk;
          o = tag_occ[bx_tag];
          s = bx_stream[3*k+:3];
          idx = bx_index[20*k+:20];
          kk = key(o, s, idx);
          if (!expv.exists(kk)) begin
            $error("unexpected output occ %0d stream %0d index %0d", o, s, idx);
            errors++;
          end else begin
            if (gotv.exists(kk)) begin
              $error("repeated output occ %0d stream %0d index %0d", o, s, idx);
              errors++;
            end
            gotv[kk] = bx_data[32*k+:32];
            compares++;
            if (bx_data[32*k+:32] !== expv[kk]) begin
              $error("occ %0d mode %0d stream %0d index %0d got %h expected %h", o, occ_mode[o], s,
                     idx, bx_data[32*k+:32], expv[kk]);
              errors++;
            end
          end
        end
      end
    end
  end

  task automatic measure(int o);
    int d = decim(occ_mode[o]);
    for (int s = 0; s < 8; s++) begin
      real f = occ_freq[o][s] * d;
      real re = 0, im = 0, g, db;
      f = f - $floor(f + 0.5);
      for (int k = 0; k < occ_kept[o]; k++) begin
        int v = gotv[key(o, s, k)];
        real yi = $itor($signed(v[15:0]));
        real yq = $itor($signed(v[31:16]));
        re += yi * $cos(2.0 * PI * f * k) + yq * $sin(2.0 * PI * f * k);
        im += yq * $cos(2.0 * PI * f * k) - yi * $sin(2.0 * PI * f * k);
      end
      g  = $sqrt(re * re + im * im) / (occ_kept[o] * 16000.0);
      db = 20.0 * $log10(g + 1e-12);
      measures++;
      if (s < 4 || d == 1) begin
        $display("mode %0d tone %f passband gain %f dB", d, occ_freq[o][s], db);
        if (db > 0.1 || db < -0.1) begin
          $error("passband gain %f dB at %f", db, occ_freq[o][s]);
          errors++;
        end
      end else begin
        $display("mode %0d tone %f alias rejection %f dB", d, occ_freq[o][s], db);
        if (db > -60.0) begin
          $error("alias at %f only %f dB down", occ_freq[o][s], db);
          errors++;
        end
      end
    end
  endtask

  initial begin
    int watchdog;
    n_rounds = 0;
    occ_n = 0;
    for (int i = 0; i < MAX_OCC; i++) occ_bad_seen[i] = 0;
    if (!DAMAGE) begin
      for (int m = 0; m < 4; m++) begin
        add_occasion(m, 0, m == 3 ? 5 : 7, 20, 0, 0);
        set_tones(occ_n, m);
        add_occasion(m, 1, m == 3 ? 7 : 8, 1, 0, 0);
      end
    end else begin
      add_occasion(1, 0, 6, 20, 1, 0);
      add_occasion(2, 0, 5, 1, 1, 1);
      add_occasion(0, 0, 6, 1, 0, 0);
      add_occasion(3, 0, 4, 1, 1, 0);
    end
    n_rounds += 40;
    repeat (3) @(posedge clk);
    rst_n = 1;
    watchdog = 0;
    while (cyc < 4 * n_rounds + 8) begin
      @(posedge clk);
      watchdog++;
      if (watchdog > 8 * MAX_ROUNDS) begin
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
    foreach (expv[kk]) if (!gotv.exists(kk)) begin
      $error("missing output %0d", kk);
      errors++;
      break;
    end
    for (int o = 0; o < occ_n; o++) begin
      if (occ_tone[o]) measure(o);
      if (occ_bad_seen[o] != (occ_expect_bad[o] ? 1 : 0)) begin
        $error("occasion %0d bad pulses %0d expected %0d", o, occ_bad_seen[o], occ_expect_bad[o]);
        errors++;
      end
    end
    $display("%0d comparisons, %0d tone measurements, %0d errors", compares, measures, errors);
    if (errors == 0 && compares > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_bx_modes;
  tb_bx #(.DAMAGE(0)) tb ();
endmodule

module tb_bx_damage;
  tb_bx #(.DAMAGE(1)) tb ();
endmodule
