module tb_formal_armq;

  localparam int CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic        round_next = 1'b0;
  logic        phase_last = 1'b0;
  logic        realign_pending = 1'b0;
  logic        jump_next = 1'b0;
  logic [31:0] upcoming_count = '0;
  logic [31:0] count_plus1 = '0;
  logic        arm_valid = 1'b0;
  logic        arm_ready;
  logic [ 3:0] arm_tag = '0;
  logic [31:0] arm_time = '0;
  logic        arm_fire;
  logic [ 3:0] arm_fire_tag;
  logic        cancel_valid;
  logic [ 3:0] cancel_tag;
  logic [ 3:0] cancel_reason;

  ipr_tm_arm_queue dut (.*);

  // a four-cycle round with a realignment window of 64 cycles every 400,
  // the count near the arm times so that fires, late entries and jumps mix
  int phase = 0;
  int since_strobe = 1000;
  logic [31:0] count = 32'd100;
  logic [31:0] next_time = 32'd120;
  logic jump_due = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 0;
      since_strobe <= 1000;
    end else begin
      since_strobe <= since_strobe + 1;
      if (round_next) begin
        phase <= 0;
        count <= upcoming_count;
      end else if (phase != 3) begin
        phase <= phase + 1;
      end
      if ($urandom_range(399) == 0 && since_strobe > 100) begin
        since_strobe <= 0;
        jump_due <= ($urandom_range(1) == 0);
      end
    end
  end

  always @(*) begin
    realign_pending = (since_strobe < 64);
    phase_last = (phase == 3);
    jump_next = (since_strobe == 63) && jump_due;
    round_next = (since_strobe == 63) || (phase_last && !(since_strobe >= 60 && since_strobe < 63));
    count_plus1 = count + 32'd1;
    upcoming_count = (since_strobe == 63) ? count + 32'd16 : count_plus1;
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      arm_valid <= ($urandom_range(99) < 6);
      arm_tag   <= 4'($urandom);
      arm_time  <= count + 32'($urandom_range(1, 40)) - ($urandom_range(9) == 0 ? 32'd30 : 32'd0);
      rst_n     <= (cycle % 20011 != 20010);
      @(posedge clk);
    end
    arm_valid <= 1'b0;
    repeat (400) @(posedge clk);
    if (dut.u_formal_armq_chk.fires > 100 && dut.u_formal_armq_chk.jump_cancels > 10 &&
        dut.u_formal_armq_chk.exits > dut.u_formal_armq_chk.fires) begin
      $display("exits: %0d, fires: %0d, jump cancels: %0d", dut.u_formal_armq_chk.exits,
               dut.u_formal_armq_chk.fires, dut.u_formal_armq_chk.jump_cancels);
      $display("TEST PASSED");
    end else begin
      $display("exits: %0d, fires: %0d, jump cancels: %0d", dut.u_formal_armq_chk.exits,
               dut.u_formal_armq_chk.fires, dut.u_formal_armq_chk.jump_cancels);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(2 * CYCLES + 5000);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
