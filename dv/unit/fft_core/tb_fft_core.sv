import "DPI-C" function void fft_ref_load(
  input int index,
  input int re,
  input int im
);
import "DPI-C" function int fft_ref_run(
  input int log2n,
  input int inverse
);
import "DPI-C" function int fft_ref_out_re(input int bin);
import "DPI-C" function int fft_ref_out_im(input int bin);
import "DPI-C" function int fft_ref_out_exp(
  input int in_exp,
  input int log2n
);

// scenarios: 0 forward sizes, 1 inverse sizes, 2 extreme inputs, 3 mixed
// jobs with stalls and gaps
module tb_fft_core #(
    parameter int SCENARIO  = 0,
    parameter int LOG2N_MAX = 13
);
  localparam int DATA_W = 18;
  localparam int META_W = 8;
  localparam int NSTAGE = LOG2N_MAX - 2;
  localparam int PIPE_LAT = 5 * NSTAGE + 8;
  localparam int FULL = (1 << 17) - 1;
  localparam int MAX_N = 8192;
  localparam longint WATCHDOG = 400000;

  typedef enum int {
    RANDOM,
    TONE,
    IMPULSE,
    ALL_MAX,
    ALL_MIN,
    WORST,
    NOISE
  } kind_t;

  typedef struct {
    int log2n;
    int inverse;
    int meta;
    int exp;
    kind_t kind;
    int param;
    bit stall;
  } job_t;

  typedef struct {
    int log2n;
    int inverse;
    int meta;
    int exp;
    int re[];
    int im[];
    longint start;
    bit timed;
  } expect_t;

  logic clk = 0;
  logic rst_n = 0;
  logic in_valid = 0;
  logic in_ready;
  logic [8*DATA_W-1:0] in_data = '0;
  logic in_first = 0;
  logic in_last = 0;
  logic [3:0] in_log2n = 4'd8;
  logic in_inverse = 0;
  logic [META_W-1:0] in_meta = '0;
  logic [7:0] in_exp = '0;
  logic out_valid;
  logic [8*DATA_W-1:0] out_data;
  logic [4*13-1:0] out_index;
  logic out_first;
  logic out_last;
  logic [3:0] out_log2n;
  logic [META_W-1:0] out_meta;
  logic [7:0] out_exp;

  always #1 clk = ~clk;

  ipr_fft_core #(
      .DATA_W(DATA_W),
      .META_W(META_W),
      .LOG2N_MIN(8),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .in_first(in_first),
      .in_last(in_last),
      .in_log2n(in_log2n),
      .in_inverse(in_inverse),
      .in_meta(in_meta),
      .in_exp(in_exp),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_index(out_index),
      .out_first(out_first),
      .out_last(out_last),
      .out_log2n(out_log2n),
      .out_meta(out_meta),
      .out_exp(out_exp)
  );

  longint cycle = 0;
  int errors = 0;
  int compared = 0;
  int jobs_done = 0;
  int jobs_sent = 0;
  expect_t pending[$];
  job_t plan[$];

  always @(posedge clk) cycle <= cycle + 1;

  // input handshake as seen by the core
  logic   in_taken;
  longint taken_cycle;

  always @(posedge clk) begin
    in_taken <= in_valid && in_ready;
    taken_cycle <= cycle;
  end

  function automatic int sat18(real v);
    longint r = longint'($floor(v + 0.5));
    if (r > FULL) r = FULL;
    if (r < -FULL - 1) r = -FULL - 1;
    return int'(r);
  endfunction

  // stimulus and expected result of one job
  function automatic expect_t make_job(job_t j);
    expect_t e;
    int n = 1 << j.log2n;
    real pi = 3.14159265358979;
    e.log2n = j.log2n;
    e.inverse = j.inverse;
    e.meta = j.meta;
    e.exp = j.exp;
    e.re = new[n];
    e.im = new[n];
    for (int i = 0; i < n; i++) begin
      int re, im;
      case (j.kind)
        RANDOM: begin
          re = $urandom_range(2 * FULL + 1) - FULL - 1;
          im = $urandom_range(2 * FULL + 1) - FULL - 1;
        end
        TONE: begin
          re = sat18(FULL * $cos(2.0 * pi * j.param * i / n));
          im = sat18(FULL * $sin(2.0 * pi * j.param * i / n));
        end
        IMPULSE: begin
          re = (i == j.param) ? FULL : 0;
          im = (i == j.param) ? -FULL - 1 : 0;
        end
        ALL_MAX: begin
          re = FULL;
          im = FULL;
        end
        ALL_MIN: begin
          re = -FULL - 1;
          im = -FULL - 1;
        end
        WORST: begin
          // extremes whose signs follow bin param, so the sum of
          // all magnitudes lands on one output component
          re = ($cos(2.0 * pi * j.param * i / n) >= 0) ? FULL : -FULL - 1;
          im = (($sin(2.0 * pi * j.param * i / n) >= 0) != j.inverse) ? FULL : -FULL - 1;
        end
        default: begin
          re = $urandom_range(2047) - 1024;
          im = $urandom_range(2047) - 1024;
        end
      endcase
      fft_ref_load(i, re, im);
      e.re[i] = re;
      e.im[i] = im;
    end
    if (fft_ref_run(j.log2n, j.inverse) != 0) begin
      $error("model refused size %0d", n);
      errors++;
    end
    // inputs were kept for the driver, outputs replace them below
    return e;
  endfunction

  // driver
  // Inputs are written with blocking assignments on the falling edge, and a
  // beat counts as taken only from the sampler above. Two nonblocking writes
  // to one input in the same step (end of one job, start of the next) are
  // not applied in execution order by every simulator.
  task automatic drive(job_t j);
    expect_t e = make_job(j);
    expect_t x;
    int n = 1 << j.log2n;
    x.log2n = e.log2n;
    x.inverse = e.inverse;
    x.meta = e.meta;
    x.exp = fft_ref_out_exp(j.exp, j.log2n);
    x.re = new[n];
    x.im = new[n];
    for (int k = 0; k < n; k++) begin
      x.re[k] = fft_ref_out_re(k);
      x.im[k] = fft_ref_out_im(k);
    end
    x.timed = (SCENARIO != 3);
    for (int b = 0; b < n / 4; b++) begin
      if (j.stall && b > 0 && $urandom_range(7) == 0) begin
        in_valid = 0;
        repeat ($urandom_range(5) + 1) @(negedge clk);
      end
      in_valid = 1;
      in_first = (b == 0);
      in_last = (b == n / 4 - 1);
      in_log2n = j.log2n[3:0];
      in_inverse = j.inverse[0];
      in_meta = j.meta[META_W-1:0];
      in_exp = j.exp[7:0];
      for (int q = 0; q < 4; q++) begin
        in_data[2*q*DATA_W+:DATA_W] = e.re[4*b+q][DATA_W-1:0];
        in_data[(2*q+1)*DATA_W+:DATA_W] = e.im[4*b+q][DATA_W-1:0];
      end
      @(negedge clk);
      while (!in_taken) @(negedge clk);
      if (b == 0) begin
        x.start = taken_cycle;
        pending.push_back(x);
      end
    end
    in_valid = 0;
    in_first = 0;
    in_last  = 0;
    jobs_sent++;
  endtask

  // monitor
  int beat = 0;
  bit seen[MAX_N];
  longint first_cycle;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        $error("output beat without a job");
        errors++;
      end else begin
        automatic int n = 1 << pending[0].log2n;
        automatic int m = n / 4;
        automatic int kp = out_index[12:0];
        if (beat == 0) begin
          first_cycle = cycle;
          for (int k = 0; k < n; k++) seen[k] = 0;
          if (pending[0].timed && first_cycle - pending[0].start != PIPE_LAT + m + 1) begin
            $error("latency %0d, expected %0d", first_cycle - pending[0].start, PIPE_LAT + m + 1);
            errors++;
          end
        end
        if (out_first !== (beat == 0) || out_last !== (beat == m - 1)) begin
          $error("framing wrong at beat %0d", beat);
          errors++;
        end
        if (out_log2n !== pending[0].log2n[3:0] || out_meta !== pending[0].meta[META_W-1:0]
                    || out_exp !== pending[0].exp[7:0]) begin
          $error("job fields wrong at beat %0d", beat);
          errors++;
        end
        for (int q = 0; q < 4; q++) begin
          automatic int bin = out_index[13*q+:13];
          automatic int re = $signed(out_data[2*q*DATA_W+:DATA_W]);
          automatic int im = $signed(out_data[(2*q+1)*DATA_W+:DATA_W]);
          if (bin != q * m + kp || bin >= n || seen[bin]) begin
            $error("lane %0d bin %0d breaks the quarter order", q, bin);
            errors++;
          end else begin
            seen[bin] = 1;
            compared++;
            if (re != pending[0].re[bin] || im != pending[0].im[bin]) begin
              if (errors < 20)
                $error(
                    "n=%0d inv=%0d bin %0d: got %0d,%0d expected %0d,%0d",
                    n,
                    pending[0].inverse,
                    bin,
                    re,
                    im,
                    pending[0].re[bin],
                    pending[0].im[bin]
                );
              errors++;
            end
          end
        end
        if (beat == m - 1) begin
          beat = 0;
          jobs_done++;
          void'(pending.pop_front());
        end else begin
          beat++;
        end
      end
    end
  end

  // job plans
  function automatic void add(int log2n, int inverse, kind_t kind, int param, bit stall = 0);
    job_t j;
    j.log2n = log2n;
    j.inverse = inverse;
    j.kind = kind;
    j.param = param;
    j.stall = stall;
    j.meta = $urandom_range(255);
    j.exp = $urandom_range(40) - 20;
    plan.push_back(j);
  endfunction

  initial begin
    if (SCENARIO == 0 || SCENARIO == 1) begin
      for (int l = 8; l <= LOG2N_MAX; l++) begin
        add(l, SCENARIO, RANDOM, 0);
        add(l, SCENARIO, TONE, 1);
        add(l, SCENARIO, TONE, (1 << l) / 3);
        add(l, SCENARIO, TONE, (1 << l) - 5);
        add(l, SCENARIO, IMPULSE, 0);
        add(l, SCENARIO, IMPULSE, 77);
      end
    end else if (SCENARIO == 2) begin
      for (int l = 8; l <= LOG2N_MAX; l++) begin
        for (int inv = 0; inv < 2; inv++) begin
          if (l == 8 || l == 11 || l == LOG2N_MAX || inv == 0) begin
            add(l, inv, ALL_MAX, 0);
            add(l, inv, ALL_MIN, 0);
            add(l, inv, WORST, 3);
          end
        end
      end
    end else begin
      automatic int sizes[] = '{8, 8, 10, 11, 11, 9, 8, 12, 8, 13, 8, 8};
      foreach (sizes[i]) begin
        add(sizes[i], $urandom_range(1), (i % 2) ? RANDOM : NOISE, 0, (i % 3) == 1);
      end
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    foreach (plan[i]) begin
      drive(plan[i]);
      if (SCENARIO == 3 && $urandom_range(2) == 0) repeat ($urandom_range(300)) @(negedge clk);
    end
    while (jobs_done < plan.size() && cycle < WATCHDOG) @(negedge clk);
    repeat (20) @(negedge clk);
    if (cycle >= WATCHDOG) begin
      $error("watchdog: %0d of %0d jobs done", jobs_done, plan.size());
      errors++;
    end
    errors += dut.u_fft_core_checker.failures;
    $display("jobs %0d, points compared %0d, errors %0d", jobs_done, compared, errors);
    if (errors == 0 && compared > 0 && jobs_done == plan.size()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG + 1000);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_fft_core_fwd;
  tb_fft_core #(.SCENARIO(0)) u_tb ();
endmodule

module tb_fft_core_inv;
  tb_fft_core #(.SCENARIO(1)) u_tb ();
endmodule

module tb_fft_core_extremes;
  tb_fft_core #(.SCENARIO(2)) u_tb ();
endmodule

module tb_fft_core_mixed;
  tb_fft_core #(.SCENARIO(3)) u_tb ();
endmodule

module tb_fft_core_inv_small;
  tb_fft_core #(
      .SCENARIO (1),
      .LOG2N_MAX(11)
  ) u_tb ();
endmodule
