`include "ipr_defs.vh"

// scenarios: 0 repetition counts and extremes, 1 every mask, 2 wide mode
// occasions back to back at the highest kept rate
module tb_cp_window #(
    parameter int SCENARIO = 0
);
  localparam int TW = `IPR_TAG_W;
  localparam int CXW = `IPR_CX_W;
  localparam longint WATCHDOG = 3000000;

  typedef struct {
    int tag;
    int log2n;
    int nrep;
    int smask;
    int kind;
    int amplitude;
    int rate;
    int gap;
  } occasion_t;

  typedef struct {
    int tag;
    int stream;
    int log2n;
    int exp;
    int re[];
    int im[];
  } job_t;

  logic clk = 0;
  logic rst_n = 0;
  logic [1:0] bx_valid = '0;
  logic [5:0] bx_stream = '0;
  logic [4*`IPR_BX_W-1:0] bx_data = '0;
  logic [39:0] bx_index = '0;
  logic [TW-1:0] bx_tag = '0;
  logic [TW-1:0] ctx_rd_tag;
  logic [CXW-1:0] ctx_rd_hdr;
  logic fin_valid;
  logic fin_ready = 1;
  logic [8*`IPR_FFT_IN_W-1:0] fin_data;
  logic fin_first;
  logic fin_last;
  logic [TW-1:0] fin_tag;
  logic [2:0] fin_stream;
  logic [3:0] fin_log2n;
  logic [`IPR_EXP_W-1:0] fin_exp;

  always #1 clk = ~clk;

  // context table stand-in with the table's one-cycle read
  logic [CXW-1:0] context_hdr[0:(1<<TW)-1];

  always @(posedge clk) ctx_rd_hdr <= context_hdr[ctx_rd_tag];

  ipr_cp_window dut (
      .clk(clk),
      .rst_n(rst_n),
      .bx_valid(bx_valid),
      .bx_stream(bx_stream),
      .bx_data(bx_data),
      .bx_index(bx_index),
      .bx_tag(bx_tag),
      .ctx_rd_tag(ctx_rd_tag),
      .ctx_rd_hdr(ctx_rd_hdr),
      .fin_valid(fin_valid),
      .fin_ready(fin_ready),
      .fin_data(fin_data),
      .fin_first(fin_first),
      .fin_last(fin_last),
      .fin_tag(fin_tag),
      .fin_stream(fin_stream),
      .fin_log2n(fin_log2n),
      .fin_exp(fin_exp)
  );

  longint cycle = 0;
  int errors = 0;
  int compared = 0;
  int jobs_seen = 0;
  int jobs_expected = 0;
  int gaps = 0;
  job_t pending[$];
  occasion_t plan[$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int sample (occasion_t o, int stream, int index, int part);
    case (o.kind)
      1: return -32768;
      2: return 32767;
      3: return (part == 0) ? 32767 : -32768;
      default: return $urandom_range(2 * o.amplitude) - o.amplitude;
    endcase
  endfunction

  // reference: repetition sum, OR of magnitudes, shift, rounding
  function automatic void expect_jobs(occasion_t o, ref int sum_re[8][], ref int sum_im[8][]);
    int n = 1 << o.log2n;
    for (int s = 0; s < 8; s++) begin
      job_t j;
      int   bits = 0;
      int   orv = 0;
      int   sh;
      if (!o.smask[s]) continue;
      for (int p = 0; p < n; p++) begin
        orv |= (sum_re[s][p] < 0) ? -sum_re[s][p] - 1 : sum_re[s][p];
        orv |= (sum_im[s][p] < 0) ? -sum_im[s][p] - 1 : sum_im[s][p];
      end
      while (orv >> bits) bits++;
      sh = bits - 17;
      j.tag = o.tag;
      j.stream = s;
      j.log2n = o.log2n;
      j.exp = sh;
      j.re = new[n];
      j.im = new[n];
      for (int p = 0; p < n; p++) begin
        j.re[p] = normalise(sum_re[s][p], sh);
        j.im[p] = normalise(sum_im[s][p], sh);
      end
      pending.push_back(j);
      jobs_expected++;
    end
  endfunction

  function automatic int normalise(int v, int sh);
    longint r;
    if (sh <= 0) return v <<< (-sh);
    r = (longint'(v) + (longint'(1) << (sh - 1))) >>> sh;
    if (r > 131071) r = 131071;
    return int'(r);
  endfunction

  // drive each bus with a single nonblocking write per edge, because some
  // simulators keep only one of several writes that a suspended task makes to
  // a variable in one time step
  task automatic run_occasion(occasion_t o);
    int n = 1 << o.log2n;
    int sum_re[8][];
    int sum_im[8][];
    int streams[$];
    logic [CXW-1:0] hdr = '0;
    hdr[`IPR_CX_FFT_LOG2] = o.log2n;
    hdr[`IPR_CX_NREP] = o.nrep;
    hdr[`IPR_CX_SMASK] = o.smask;
    context_hdr[o.tag] <= hdr;
    for (int s = 0; s < 8; s++) begin
      sum_re[s] = new[n];
      sum_im[s] = new[n];
      if (o.smask[s]) streams.push_back(s);
    end
    for (int i = 0; i < o.nrep * n; i++) begin
      int used = 0;
      for (int c = 0; c < streams.size(); c += 2) begin
        logic [1:0] valid = '0;
        logic [5:0] stream = bx_stream;
        logic [39:0] index = bx_index;
        logic [4*`IPR_BX_W-1:0] data = bx_data;
        for (int k = 0; k < 2 && c + k < streams.size(); k++) begin
          int s = streams[c+k];
          int re = sample (o, s, i, 0);
          int im = sample (o, s, i, 1);
          valid[k] = 1'b1;
          stream[3*k+:3] = s[2:0];
          index[20*k+:20] = i[19:0];
          data[32*k+:32] = {im[15:0], re[15:0]};
          sum_re[s][i%n] += re;
          sum_im[s][i%n] += im;
        end
        bx_valid <= valid;
        bx_stream <= stream;
        bx_index <= index;
        bx_data <= data;
        bx_tag <= o.tag[TW-1:0];
        @(posedge clk);
        used++;
      end
      if (used < o.rate) bx_valid <= '0;
      while (used < o.rate) begin
        @(posedge clk);
        used++;
      end
    end
    bx_valid <= '0;
    expect_jobs(o, sum_re, sum_im);
    repeat (o.gap) @(posedge clk);
  endtask

  // monitor
  int beat = 0;
  int last_stream = -1;
  bit in_occasion_jobs = 0;

  always @(posedge clk) begin
    if (rst_n && fin_valid && fin_ready) begin
      if (pending.size() == 0) begin
        $error("job beat without an expected job");
        errors++;
      end else begin
        automatic int n = 1 << pending[0].log2n;
        if (fin_tag !== pending[0].tag[TW-1:0] || fin_stream !== pending[0].stream[2:0]
                    || fin_log2n !== pending[0].log2n[3:0] || $signed(
                fin_exp
            ) != pending[0].exp) begin
          if (errors < 20)
            $error(
                "job fields: tag %0d stream %0d log2n %0d exp %0d, expected %0d %0d %0d %0d",
                fin_tag,
                fin_stream,
                fin_log2n,
                $signed(
                    fin_exp
                ),
                pending[0].tag,
                pending[0].stream,
                pending[0].log2n,
                pending[0].exp
            );
          errors++;
        end
        if (fin_first !== (beat == 0) || fin_last !== (beat == n / 4 - 1)) begin
          $error("framing wrong at beat %0d", beat);
          errors++;
        end
        for (int q = 0; q < 4; q++) begin
          automatic int re = $signed(fin_data[36*q+:18]);
          automatic int im = $signed(fin_data[36*q+18+:18]);
          compared++;
          if (re != pending[0].re[4*beat+q] || im != pending[0].im[4*beat+q]) begin
            if (errors < 20)
              $error(
                  "tag %0d stream %0d point %0d: got %0d,%0d expected %0d,%0d",
                  pending[0].tag,
                  pending[0].stream,
                  4 * beat + q,
                  re,
                  im,
                  pending[0].re[4*beat+q],
                  pending[0].im[4*beat+q]
              );
            errors++;
          end
        end
        if (beat == n / 4 - 1) begin
          beat = 0;
          jobs_seen++;
          void'(pending.pop_front());
        end else begin
          beat++;
        end
      end
    end
    // jobs of one occasion follow each other without a gap while ready
    if (rst_n && fin_ready && !fin_valid && beat != 0) gaps++;
  end

  // random back-pressure in the first scenario
  always @(posedge clk) begin
    if (SCENARIO == 0) fin_ready <= ($urandom_range(3) != 0);
  end

  function automatic void add(int log2n, int nrep, int smask, int kind, int amplitude, int rate,
                              int gap);
    occasion_t o;
    o.tag = plan.size() % 16;
    o.log2n = log2n;
    o.nrep = nrep;
    o.smask = smask;
    o.kind = kind;
    o.amplitude = amplitude;
    o.rate = rate;
    o.gap = gap;
    plan.push_back(o);
  endfunction

  initial begin
    for (int t = 0; t < 16; t++) context_hdr[t] = '0;
    if (SCENARIO == 0) begin
      add(11, 1, 8'hff, 0, 32767, 1, 20);
      add(11, 2, 8'ha5, 0, 32767, 1, 20);
      add(11, 6, 8'h01, 0, 32767, 1, 20);
      add(11, 12, 8'h81, 0, 32767, 1, 20);
      add(11, 12, 8'h3c, 1, 0, 1, 20);
      add(11, 12, 8'h42, 2, 0, 1, 20);
      add(11, 2, 8'h18, 3, 0, 1, 20);
      add(11, 6, 8'hff, 0, 40, 1, 20);
      add(12, 1, 8'h0f, 0, 1, 1, 20);
      add(11, 1, 8'h80, 0, 0, 1, 20);
    end else if (SCENARIO == 1) begin
      for (int m = 1; m < 256; m++) add(11, 1, m, 0, (1 << (m % 16)) - (m % 16 == 15), 1, 4);
    end else begin
      add(13, 1, 8'hff, 0, 32767, 4, 4 * 385);
      add(13, 2, 8'hff, 0, 2000, 4, 4 * 385);
      add(12, 1, 8'hff, 0, 32767, 4, 4 * 385);
      add(13, 1, 8'hff, 0, 32767, 4, 4 * 385);
      add(11, 1, 8'hff, 0, 32767, 8, 4 * 385);
      add(13, 1, 8'hff, 0, 500, 4, 4 * 385);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    foreach (plan[i]) run_occasion(plan[i]);
    while (jobs_seen < jobs_expected && cycle < WATCHDOG) @(posedge clk);
    repeat (20) @(posedge clk);
    if (cycle >= WATCHDOG) begin
      $error("watchdog: %0d of %0d jobs", jobs_seen, jobs_expected);
      errors++;
    end
    if (SCENARIO != 0 && gaps != 0) begin
      $error("%0d gap cycles inside jobs", gaps);
      errors++;
    end
    errors += dut.u_cpw_checker.failures;
    $display("jobs %0d of %0d, points compared %0d, errors %0d", jobs_seen, jobs_expected,
             compared, errors);
    if (errors == 0 && compared > 0 && jobs_seen == jobs_expected) $display("TEST PASSED");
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

module tb_cp_window_reps;
  tb_cp_window #(.SCENARIO(0)) u_tb ();
endmodule

module tb_cp_window_masks;
  tb_cp_window #(.SCENARIO(1)) u_tb ();
endmodule

module tb_cp_window_wide;
  tb_cp_window #(.SCENARIO(2)) u_tb ();
endmodule
