`include "ipr_defs.vh"

module tb_det_scan_reset;

  localparam int PW = `IPR_PROF_W;
  localparam int PIECE_W = 3 * PW + 16;
  localparam int LOG2N = 8;
  localparam int WORDS = (1 << LOG2N) / 4;
  localparam int CUTS = WORDS + 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic start = 1'b0;
  logic [39:0] alpha_level = 40'd0;
  wire ready;
  wire pb_rd_en;
  wire [11:0] pb_rd_addr;
  logic [4*PW-1:0] pb_rd_data;
  wire read_done;
  wire done;
  wire [42:0] noise_sum;
  wire [11:0] noise_count;
  wire lane_valid;
  wire [1:0] lane_set;
  wire [3:0] lane_log2n;
  wire [8:0] lane_word;
  wire [PIECE_W-1:0] piece_rd_data;
  wire [8*PIECE_W-1:0] heads;
  wire [7:0] heads_at_boundary;
  wire [8*PW-1:0] first_powers;
  wire [8*PW-1:0] last_powers;

  ipr_det_scan #(
      .PIECE_W(PIECE_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .set              (2'd0),
      .parity           (1'b0),
      .base             (12'd0),
      .log2n            (4'(LOG2N)),
      .alpha_level      (alpha_level),
      .ready            (ready),
      .pb_rd_en         (pb_rd_en),
      .pb_rd_addr       (pb_rd_addr),
      .pb_rd_data       (pb_rd_data),
      .read_done        (read_done),
      .done             (done),
      .noise_sum        (noise_sum),
      .noise_count      (noise_count),
      .lane_valid       (lane_valid),
      .lane_set         (lane_set),
      .lane_log2n       (lane_log2n),
      .lane_word        (lane_word),
      .lane_boundary    (4'd0),
      .lane_owned       (4'd0),
      .lane_owner       (32'd0),
      .piece_rd_en      (1'b0),
      .piece_rd_parity  (1'b0),
      .piece_rd_quarter (2'd0),
      .piece_rd_id      (8'd0),
      .piece_rd_data    (piece_rd_data),
      .heads            (heads),
      .heads_at_boundary(heads_at_boundary),
      .first_powers     (first_powers),
      .last_powers      (last_powers)
  );

  // profile buffer, two cycles from address to data
  logic [4*PW-1:0] profile[0:WORDS-1];
  logic [4*PW-1:0] pb_stage;

  always @(posedge clk) begin
    if (pb_rd_en) pb_stage <= profile[pb_rd_addr[$clog2(WORDS)-1:0]];
    pb_rd_data <= pb_stage;
  end

  int errors = 0;
  int dones = 0;

  always @(posedge clk) if (rst_n && done) dones++;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic fill_profile();
    for (int w = 0; w < WORDS; w++)
      for (int q = 0; q < 4; q++) profile[w][PW*q+:PW] = $urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 4095);
  endtask

  // reference sum and count of the bins below the level
  task automatic expect_noise(output longint sum, output int count);
    sum = 0;
    count = 0;
    for (int w = 0; w < WORDS; w++)
      for (int q = 0; q < 4; q++)
        if (longint'(profile[w][PW*q+:PW]) < longint'(alpha_level)) begin
          sum += profile[w][PW*q+:PW];
          count++;
        end
  endtask

  task automatic begin_pass();
    @(negedge clk iff ready);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // one whole pass: exactly one done, with the sums of this profile
  task automatic full_pass(input string label);
    longint sum;
    int count;
    int first = dones;

    fill_profile();
    alpha_level = 40'd2048;
    expect_noise(sum, count);
    begin_pass();
    repeat (WORDS + 20) @(negedge clk);
    if (dones != first + 1) fail($sformatf("%s: %0d done pulses for one pass", label, dones - first));
    if (noise_sum != 43'(sum) || noise_count != 12'(count))
      fail($sformatf("%s: noise %0d/%0d, expected %0d/%0d", label, noise_sum, noise_count, sum, count));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    full_pass("first pass");

    // a pass cut by a one-cycle reset at every offset gives no done
    // afterwards, and the next pass is whole again
    for (int cut = 0; cut < CUTS; cut++) begin
      int seen;

      fill_profile();
      begin_pass();
      repeat (cut) @(negedge clk);
      seen = dones;
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (WORDS + 20) @(negedge clk);
      if (dones != seen) fail($sformatf("cut at %0d: %0d done pulses after the reset", cut, dones - seen));
      full_pass($sformatf("pass after the cut at %0d", cut));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #200000;
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
