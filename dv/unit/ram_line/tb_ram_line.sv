module tb_ram_line #(
    parameter int LOG2H = 5,
    parameter int WIDTH = 152,
    parameter logic [63:0] SHAPE = "256x128",
    parameter int ADVANCES = 30000,
    parameter bit MID_RESETS = 0
);
  localparam int H = 1 << LOG2H;
  localparam longint WATCHDOG = 8 * ADVANCES + 1000;

  logic clk = 0;
  logic rst_n = 0;
  logic advance = 0;
  logic [LOG2H-1:0] position = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [WIDTH-1:0] rd_data;

  always #1 clk = ~clk;

  ipr_ram_line #(
      .LOG2H(LOG2H),
      .WIDTH(WIDTH),
      .SHAPE(SHAPE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .position(position),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[H];
  bit model_known[H];
  bit exp_valid = 0;
  bit exp_known = 0;
  logic [WIDTH-1:0] exp_word;
  int errors = 0;
  int compared = 0;
  int restarts = 0;
  int resets = 0;
  int back_to_back = 0;
  longint cycle = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] w;
    for (int i = 0; i < WIDTH; i += 32) w[i+:32] = $urandom;
    return w;
  endfunction

  // compare the clock that ends, then apply its advance
  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
    if (exp_valid && exp_known) begin
      compared++;
      if (rd_data !== exp_word) begin
        errors++;
        if (errors < 20) $error("after position %0d read %h, expected %h", position, rd_data, exp_word);
      end
    end
    if (!rst_n) begin
      for (int i = 0; i < H; i++) model_known[i] = 0;
      exp_valid = 0;
    end else if (advance) begin
      exp_valid = 1;
      exp_known = model_known[(int'(position) + 1) % H];
      exp_word = model[(int'(position) + 1) % H];
      model[position] = wr_data;
      model_known[position] = 1;
    end
  endtask

  int next = 0;
  bit last_advanced = 0;

  // The transform core advances its stages while in reset, with positions
  // that run on from the traffic or from power-up until its zeros arrive.
  // Every even position fetches, and nothing of it may count after the reset.
  task automatic reset_line(bit power_up);
    int length = 2 + $urandom % 8;
    int drain = $urandom % length;
    rst_n <= 0;
    for (int c = 0; c < length; c++) begin
      advance <= 1;
      if (c >= drain) position <= '0;
      else if (power_up) position <= LOG2H'($urandom);
      else position <= LOG2H'(next + c);
      wr_data <= random_word();
      step();
    end
    rst_n <= 1;
    next = 0;
    resets++;
  endtask

  initial begin
    for (int i = 0; i < H; i++) model_known[i] = 0;
    reset_line(1);

    for (int n = 0; n < ADVANCES; n++) begin
      int gap;
      bit after_reset;
      after_reset = 0;
      if (MID_RESETS && ($urandom % 500) == 0) begin
        reset_line(0);
        after_reset = 1;
      end
      // restart at 0 now and then, at any position of the lap
      if (($urandom % 1500) == 0 && next != 0) begin
        next = 0;
        restarts++;
        for (int i = 0; i < H; i++) model_known[i] = 0;
        exp_valid = 0;
      end
      // the first clock after a reset always advances
      gap = (!after_reset && $urandom % 3 == 0) ? $urandom % 4 : 0;
      repeat (gap) begin
        advance <= 0;
        wr_data <= random_word();
        step();
        last_advanced = 0;
      end
      if (last_advanced) back_to_back++;
      advance <= 1;
      position <= LOG2H'(next);
      wr_data <= random_word();
      step();
      last_advanced = 1;
      next = (next + 1) % H;
    end
    advance <= 0;
    repeat (4) step();

    $display("compared %0d words, %0d restarts, %0d resets, %0d back-to-back advances", compared,
             restarts, resets, back_to_back);
    if (errors == 0 && dut.u_ram_line_chk.failures == 0 && compared > ADVANCES / 2 && restarts > 2
        && resets > (MID_RESETS ? 10 : 0))
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d mismatches, %0d checker failures", errors, dut.u_ram_line_chk.failures);
    $finish;
  end

endmodule

module tb_ram_line_short;
  tb_ram_line #(.LOG2H(5)) u_tb ();
endmodule

module tb_ram_line_reset;
  tb_ram_line #(
      .LOG2H(5),
      .MID_RESETS(1)
  ) u_tb ();
endmodule

module tb_ram_line_long;
  tb_ram_line #(
      .LOG2H(10),
      .ADVANCES(40000)
  ) u_tb ();
endmodule
