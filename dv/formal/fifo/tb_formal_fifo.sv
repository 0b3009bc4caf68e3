module tb_formal_fifo;

  localparam int WIDTH = 12;
  localparam int DEPTH = 4;
  localparam int AW = 2;
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [     AW:0] count;

  ipr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  int unsigned checks = 0;
  int unsigned errors = 0;
  logic [WIDTH-1:0] sent[$];

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      sent.delete();
    end else begin
      if (out_valid && out_ready) begin
        checks++;
        if (sent.size() == 0 || out_data != sent[0]) begin
          errors++;
          $error("word %0h out of order", out_data);
        end
        if (sent.size() != 0) void'(sent.pop_front());
      end
      if (in_valid && in_ready) sent.push_back(in_data);
    end
  end

  // random traffic in phases of different fill pressure
  initial begin
    int in_pct;
    int out_pct;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        in_pct  = $urandom_range(10, 95);
        out_pct = $urandom_range(10, 95);
      end
      in_valid  <= ($urandom_range(99) < in_pct);
      in_data   <= WIDTH'($urandom);
      out_ready <= ($urandom_range(99) < out_pct);
      rst_n     <= (cycle % 9973 != 9972);
      @(posedge clk);
    end
    if (checks > 1000 && errors == 0 && dut.u_formal_fifo_chk.pops == checks) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $display("checks: %0d, errors: %0d", checks, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(4 * CYCLES + 1000);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
