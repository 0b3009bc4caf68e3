module tb_ram_sp_case #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 8,
    parameter logic [63:0] SHAPE = "AUTO",
    parameter int OPS = 6000
) (
    input logic clk,
    output int errors,
    output int compared,
    output bit done
);
  localparam int AW = $clog2(DEPTH);

  logic en = 0;
  logic we = 0;
  logic [AW-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;

  ipr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .SHAPE(SHAPE)
  ) dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  bit exp_valid = 0;
  logic [WIDTH-1:0] exp_word;
  int error_count = 0;
  int compare_count = 0;

  assign errors   = error_count;
  assign compared = compare_count;

  // drive on the falling edge
  initial begin
    done = 0;
    for (int i = 0; i < DEPTH; i++) known[i] = 0;
    for (int n = 0; n < OPS; n++) begin
      logic [WIDTH+31:0] fill;
      logic [WIDTH-1:0] w;
      // Draw into a word with room for the last 32 bits. Verilator keeps the
      // bits that a part-select writes past the end of a word, and the
      // model's word then differs from a clean read of the same value.
      for (int i = 0; i < WIDTH; i += 32) fill[i+:32] = $urandom;
      w = fill[WIDTH-1:0];
      @(negedge clk);
      en <= ($urandom % 4) != 0;
      we <= ($urandom % 2) == 0;
      addr <= AW'($urandom % DEPTH);
      wdata <= w;
    end
    @(negedge clk);
    en <= 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    done = 1;
  end

  // compare the read of the clock before, then take this clock's request
  always @(posedge clk) begin
    // read data is valid in the clock after the read only, because a
    // macro write also changes its output
    if (exp_valid) begin
      compare_count++;
      if (rdata !== exp_word) begin
        error_count++;
        if (error_count < 10) $error("%m: read %h, expected %h", rdata, exp_word);
      end
    end
    exp_valid = en && !we && known[addr];
    exp_word  = model[addr];
    if (en && we) begin
      model[addr] = wdata;
      known[addr] = 1;
    end
  end
endmodule

module tb_ram_dp_case #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int OPS = 6000
) (
    input logic clk,
    output int errors,
    output int compared,
    output bit done
);
  localparam int AW = $clog2(DEPTH);
  localparam int NB = WIDTH / 8;

  logic [NB-1:0] wr_en = '0;
  logic [AW-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 0;
  logic [AW-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;

  ipr_ram_dp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .BYTES(1)
  ) dut (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [NB-1:0] known[DEPTH];
  bit exp_valid = 0;
  logic [WIDTH-1:0] exp_word;
  logic [NB-1:0] exp_known;
  int error_count = 0;
  int compare_count = 0;

  assign errors   = error_count;
  assign compared = compare_count;

  // drive on the falling edge
  initial begin
    done = 0;
    for (int i = 0; i < DEPTH; i++) known[i] = '0;
    for (int n = 0; n < OPS; n++) begin
      logic [WIDTH+31:0] fill;
      logic [WIDTH-1:0] w;
      // Draw into a word with room for the last 32 bits. Verilator keeps the
      // bits that a part-select writes past the end of a word, and the
      // model's word then differs from a clean read of the same value.
      for (int i = 0; i < WIDTH; i += 32) fill[i+:32] = $urandom;
      w = fill[WIDTH-1:0];
      @(negedge clk);
      wr_en <= ($urandom % 3 == 0) ? '0 : NB'($urandom);
      wr_addr <= AW'($urandom % DEPTH);
      wr_data <= w;
      rd_en <= ($urandom % 3) != 0;
      rd_addr <= AW'($urandom % DEPTH);
    end
    @(negedge clk);
    wr_en <= '0;
    rd_en <= 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    done = 1;
  end

  // compare the last read, then take this clock's requests
  always @(posedge clk) begin
    if (exp_valid) begin
      for (int b = 0; b < NB; b++) begin
        if (exp_known[b]) begin
          compare_count++;
          if (rd_data[8*b+:8] !== exp_word[8*b+:8]) begin
            error_count++;
            if (error_count < 10)
              $error("%m: byte %0d read %h, expected %h", b, rd_data[8*b+:8], exp_word[8*b+:8]);
          end
        end
      end
    end
    // a read in the clock of a write to its word returns the old word
    if (rd_en) begin
      exp_valid = 1;
      exp_word  = model[rd_addr];
      exp_known = known[rd_addr];
    end
    for (int b = 0; b < NB; b++) begin
      if (wr_en[b]) begin
        model[wr_addr][8*b+:8] = wr_data[8*b+:8];
        known[wr_addr][b] = 1;
      end
    end
  end
endmodule

module tb_ram_tiles;
  localparam int N = 8;

  logic clk = 0;
  int errors[N];
  int compared[N];
  bit done[N];

  always #1 clk = ~clk;

  tb_ram_sp_case #(.DEPTH(512), .WIDTH(8), .SHAPE("512x8")) u_512x8 (clk, errors[0], compared[0], done[0]);
  tb_ram_sp_case #(.DEPTH(844), .WIDTH(36), .SHAPE("2048x39")) u_2048x39 (clk, errors[1], compared[1], done[1]);
  tb_ram_sp_case #(.DEPTH(16), .WIDTH(304), .SHAPE("256x128")) u_256x128 (clk, errors[2], compared[2], done[2]);
  tb_ram_sp_case #(.DEPTH(512), .WIDTH(40), .SHAPE("256x32")) u_256x32 (clk, errors[3], compared[3], done[3]);
  tb_ram_sp_case #(.DEPTH(64), .WIDTH(16)) u_auto (clk, errors[4], compared[4], done[4]);
  tb_ram_dp_case #(.DEPTH(256), .WIDTH(64)) u_dp_macro (clk, errors[5], compared[5], done[5]);
  tb_ram_dp_case #(.DEPTH(32), .WIDTH(64)) u_dp_flops (clk, errors[6], compared[6], done[6]);
  tb_ram_dp_case #(.DEPTH(16), .WIDTH(320)) u_dp_shallow (clk, errors[7], compared[7], done[7]);

`ifdef IPR_MACROS
  // the named shapes must place their macros, the small default array flops
  initial begin
    #1;
    if (0) begin
      $display("%h", u_512x8.dut.g_macro.g_depth[0].g_width[0].g_512x8.u_macro.mem[0]);
      $display("%h", u_2048x39.dut.g_macro.g_depth[0].g_width[0].g_2048x39.u_macro.mem[0]);
      $display("%h", u_256x128.dut.g_macro.g_depth[0].g_width[2].g_256x128.u_macro.mem[0]);
      $display("%h", u_256x32.dut.g_macro.g_depth[1].g_width[1].g_256x32.u_macro.mem[0]);
      $display("%h", u_auto.dut.g_flops.mem[0]);
      $display("%h", u_dp_macro.dut.g_macro.g_depth[1].g_width[0].g_128.u_macro.mem[0]);
      $display("%h", u_dp_shallow.dut.g_macro.g_depth[0].g_width[4].g_64.u_macro.mem[0]);
    end
  end
`endif

  int total_errors = 0;
  bit all_compared = 1;

  initial begin
    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5] && done[6] && done[7]);
    for (int i = 0; i < N; i++) begin
      total_errors += errors[i];
      if (compared[i] < 500) all_compared = 0;
      $display("case %0d: %0d compared, %0d errors", i, compared[i], errors[i]);
    end
    if (total_errors == 0 && all_compared) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
