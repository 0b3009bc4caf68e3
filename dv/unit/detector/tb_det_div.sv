module tb_det_div;

  localparam int RUNS = 400;
  localparam int WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // iterative divider, noise floor widths
  logic        it_start;
  logic [42:0] it_num;
  logic [11:0] it_den;
  logic        it_busy;
  logic        it_done;
  logic [31:0] it_quot;

  ipr_div_iter #(
      .NUM_W(43),
      .DEN_W(12),
      .QUO_W(32)
  ) u_iter (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (it_start),
      .numerator  (it_num),
      .denominator(it_den),
      .busy       (it_busy),
      .done       (it_done),
      .quotient   (it_quot)
  );

  // pipelined divider, interpolation widths
  logic        pp_valid;
  logic [15:0] pp_num;
  logic [15:0] pp_den;
  logic [7:0]  pp_tag;
  logic        pq_valid;
  logic [5:0]  pq_quot;
  logic [7:0]  pq_tag;

  ipr_div_pipe #(
      .WIDTH (16),
      .STAGES(6),
      .TAG_W (8)
  ) u_pipe (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (pp_valid),
      .in_num      (pp_num),
      .in_den      (pp_den),
      .in_tag      (pp_tag),
      .out_valid   (pq_valid),
      .out_quotient(pq_quot),
      .out_tag     (pq_tag)
  );

  int errors = 0;
  int compared = 0;
  int cycles = 0;
  logic [5:0] pipe_expected[256];
  int pipe_seen = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog");
      $display("TEST FAILED");
      $finish;
    end
  end

  // pipelined results checked by tag
  always @(posedge clk) begin
    if (rst_n && pq_valid) begin
      compared++;
      pipe_seen++;
      if (pq_quot !== pipe_expected[pq_tag]) begin
        errors++;
        $error("pipe tag %0d got %0d expected %0d", pq_tag, pq_quot, pipe_expected[pq_tag]);
      end
    end
  end

  initial begin
    longint unsigned count, sum, expected;
    int unsigned num, den;
    rst_n = 1'b0;
    it_start = 1'b0;
    pp_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // pipelined divider at full rate, numerator below the denominator
    for (int n = 0; n < RUNS; n++) begin
      den = $urandom_range(65535, 1);
      if (n % 4 == 0) den = $urandom_range(64, 1);
      num = $urandom_range(den - 1, 0);
      if (n % 7 == 0) num = den / 2;
      pp_valid <= 1'b1;
      pp_num <= 16'(num);
      pp_den <= 16'(den);
      pp_tag <= 8'(n);
      pipe_expected[n%256] = 6'((longint'(num) * 64) / den);
      @(posedge clk);
    end
    pp_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (pipe_seen != RUNS) begin
      errors++;
      $error("pipe returned %0d of %0d results", pipe_seen, RUNS);
    end

    // iterative divider with noise floor operands
    for (int n = 0; n < RUNS; n++) begin
      count = $urandom_range(2048, 1);
      sum = ({$urandom, $urandom} % (count << 32));
      if (n % 9 == 0) sum = (count << 32) - 1;
      it_start <= 1'b1;
      it_num <= 43'(sum);
      it_den <= 12'(count);
      @(posedge clk);
      it_start <= 1'b0;
      @(posedge clk);
      while (!it_done) @(posedge clk);
      expected = sum / count;
      compared++;
      if (it_quot !== 32'(expected)) begin
        errors++;
        $error("iter %0d / %0d got %0d expected %0d", sum, count, it_quot, expected);
      end
    end

    $display("compared %0d quotients, %0d errors", compared, errors);
    if (errors == 0 && compared > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
