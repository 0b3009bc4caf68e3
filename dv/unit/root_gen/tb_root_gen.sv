`include "ipr_defs.vh"

module tb_root_gen;

  import "DPI-C" function int rg_ref_point(input int len, input int u, input int k);

  localparam int LENGTHS[4] = '{139, 571, 839, 1151};
  localparam int RANDOM_ROOTS = 24;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic         req_valid;
  logic         req_ready;
  logic [3:0]   req_tag;
  logic [5:0]   req_root;
  logic [1:0]   req_lcode;
  logic         rt_rd_en;
  logic [9:0]   rt_rd_addr;
  logic [15:0]  rt_rd_data;
  logic         out_valid;
  logic         out_ready;
  logic [127:0] out_data;
  logic         out_last;

  ipr_root_gen dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_tag   (req_tag),
      .req_root  (req_root),
      .req_lcode (req_lcode),
      .rt_rd_en  (rt_rd_en),
      .rt_rd_addr(rt_rd_addr),
      .rt_rd_data(rt_rd_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_last  (out_last)
  );

  // context root table stub, data two clocks after the read
  // The data is unknown outside its clock, so a read taken early or late
  // shows up as a wrong root.
  logic [15:0] root_table[1024];
  logic        rt_rd_en_1;
  logic [15:0] rt_word_1;
  int          rt_spacing_errors = 0;

  always @(posedge clk) begin
    rt_rd_en_1 <= rt_rd_en;
    rt_word_1  <= root_table[rt_rd_addr];
    rt_rd_data <= rt_rd_en_1 ? rt_word_1 : 16'bx;
    if (rst_n === 1'b1 && rt_rd_en && rt_rd_en_1) begin
      rt_spacing_errors++;
      $error("root table read in consecutive clocks at %0t", $time);
    end
  end

  // request list
  int req_len[$];
  int req_u[$];
  int req_code[$];
  int exp_len[$];
  int exp_u[$];

  int errors = 0;
  int compared = 0;
  int streams_done = 0;
  int cycles = 0;
  int beat = 0;
  bit stall_mode;

  initial begin
    int code;
    for (int u = 1; u < 139; u++) begin
      req_len.push_back(139);
      req_u.push_back(u);
      req_code.push_back(0);
    end
    for (int n = 0; n < RANDOM_ROOTS; n++) begin
      code = n % 4;
      req_len.push_back(LENGTHS[code]);
      req_u.push_back(1 + $urandom_range(LENGTHS[code] - 2));
      req_code.push_back(code);
    end
    // the extremes of every length
    for (code = 0; code < 4; code++) begin
      req_len.push_back(LENGTHS[code]);
      req_u.push_back(1);
      req_code.push_back(code);
      req_len.push_back(LENGTHS[code]);
      req_u.push_back(LENGTHS[code] - 1);
      req_code.push_back(code);
    end
    for (int n = 0; n < req_u.size(); n++) root_table[n] = 16'(req_u[n]);
  end

  // driver
  int next_req;

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // inputs change only with nonblocking assignments at the edge, and a request
  // is held until the edge that sees both valid and ready
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_tag   <= '0;
      req_root  <= '0;
      req_lcode <= '0;
      next_req  <= 0;
    end else if (!req_valid || req_ready) begin
      if (next_req < req_u.size() && $urandom_range(3) != 0) begin
        req_valid <= 1'b1;
        req_tag   <= 4'(next_req >> 6);
        req_root  <= 6'(next_req & 63);
        req_lcode <= 2'(req_code[next_req]);
        next_req  <= next_req + 1;
      end else begin
        req_valid <= 1'b0;
      end
    end
  end

  // accepted requests
  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      exp_len.push_back(req_len[{req_tag, req_root}]);
      exp_u.push_back(req_u[{req_tag, req_root}]);
    end
  end

  // sink with phases of full rate and of random back-pressure
  always @(posedge clk) begin
    stall_mode <= (cycles / 5000) % 2 == 1;
    out_ready <= stall_mode ? ($urandom_range(2) != 0) : 1'b1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d of %0d streams done", streams_done, req_u.size());
      $display("TEST FAILED");
      $finish;
    end
    if (rst_n && out_valid && out_ready) begin
      int len, u, expected, got, k;
      if (exp_len.size() == 0) begin
        $error("beat without an accepted request");
        errors++;
      end else begin
        len = exp_len[0];
        u = exp_u[0];
        for (int j = 0; j < 4; j++) begin
          k = 4 * beat + j;
          expected = rg_ref_point(len, u, k);
          got = out_data[32*j+:32];
          compared++;
          if (got !== expected) begin
            errors++;
            if (errors < 20)
              $error("L=%0d u=%0d k=%0d got %08x expected %08x", len, u, k, got, expected);
          end
        end
        if (out_last !== (4 * beat + 4 >= len)) begin
          errors++;
          $error("L=%0d u=%0d beat %0d last flag %0b", len, u, beat, out_last);
        end
        if (out_last) begin
          beat <= 0;
          void'(exp_len.pop_front());
          void'(exp_u.pop_front());
          streams_done <= streams_done + 1;
        end else begin
          beat <= beat + 1;
        end
      end
    end
    if (streams_done == req_u.size() && req_u.size() > 0) begin
      errors += rt_spacing_errors;
      $display("compared %0d points of %0d streams, %0d errors", compared, streams_done, errors);
      if (errors == 0 && compared > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
  end

endmodule
