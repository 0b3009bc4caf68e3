`include "ipr_defs.vh"

module ipr_formal_armq_env (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   round_next,
    input logic                   phase_last,
    input logic                   realign_pending,
    input logic                   jump_next,
    input logic [`IPR_TIME_W-1:0] upcoming_count,
    input logic [`IPR_TIME_W-1:0] count_plus1,
    input logic                   arm_valid,
    input logic [ `IPR_TAG_W-1:0] arm_tag,
    input logic [`IPR_TIME_W-1:0] arm_time,
    input logic [             7:0] pick_seed
);

  localparam int TW = `IPR_TAG_W;
  localparam int TIME_W = `IPR_TIME_W;

  logic          arm_ready;
  logic          arm_fire;
  logic [TW-1:0] arm_fire_tag;
  logic          cancel_valid;
  logic [TW-1:0] cancel_tag;
  logic [   3:0] cancel_reason;

  ipr_tm_arm_queue dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .round_next     (round_next),
      .phase_last     (phase_last),
      .realign_pending(realign_pending),
      .jump_next      (jump_next),
      .upcoming_count (upcoming_count),
      .count_plus1    (count_plus1),
      .arm_valid      (arm_valid),
      .arm_ready      (arm_ready),
      .arm_tag        (arm_tag),
      .arm_time       (arm_time),
      .arm_fire       (arm_fire),
      .arm_fire_tag   (arm_fire_tag),
      .cancel_valid   (cancel_valid),
      .cancel_tag     (cancel_tag),
      .cancel_reason  (cancel_reason)
  );

  // reset first, then at any time
  logic started = 1'b0;
  logic live_reg = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    live_reg <= rst_n && started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // a free value taken in the first cycle and held, which the optimiser
  // cannot fold as it would a register that only feeds itself
  logic [7:0] pick;

  always @(posedge clk) begin
    if (!started) pick <= pick_seed;
  end

  // time base as the slot timer drives it: a jump comes with a realigning
  // round, and realignments are at least 64 cycles apart
  logic [6:0] since_jump_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_jump_reg <= 7'd64;
    end else if (round_next && jump_next) begin
      since_jump_reg <= 7'd0;
    end else if (since_jump_reg != 7'd64) begin
      since_jump_reg <= since_jump_reg + 7'd1;
    end
  end

  always @(*) begin
    if (jump_next) assume (round_next && realign_pending && since_jump_reg == 7'd64);
  end

  // one entry of arbitrary position is followed through the queue
  logic [7:0] pushed_reg;
  logic [7:0] exits_reg;
  logic [TW-1:0] picked_tag_reg;
  logic [TIME_W-1:0] picked_time_reg;
  logic picked_jump_reg;
  logic fire_ok_reg;
  logic [TIME_W-1:0] fire_time_reg;

  wire push = arm_valid && arm_ready;
  wire exit_now = arm_fire || cancel_valid;
  wire [TW-1:0] exit_tag = arm_fire ? arm_fire_tag : cancel_tag;
  wire [7:0] held = pushed_reg - exits_reg;
  wire [7:0] stored = held - {7'd0, exit_now};
  wire [7:0] pick_ahead = pick - exits_reg;
  wire pick_exit = exit_now && (pick_ahead == 8'd0);
  wire [7:0] pick_inside_ahead = pick_ahead - {7'd0, exit_now};
  wire pick_inside = (pick_ahead < held) && !pick_exit;
  wire pick_push = push && (pushed_reg == pick);
  wire jump = round_next && jump_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg <= 8'd0;
      exits_reg <= 8'd0;
      picked_jump_reg <= 1'b0;
    end else begin
      if (push) pushed_reg <= pushed_reg + 8'd1;
      if (exit_now) exits_reg <= exits_reg + 8'd1;
      if (pick_push) begin
        picked_tag_reg  <= arm_tag;
        picked_time_reg <= arm_time;
        picked_jump_reg <= jump;
      end else if (jump && pick_inside) begin
        picked_jump_reg <= 1'b1;
      end
    end
    fire_ok_reg   <= round_next && !jump_next;
    fire_time_reg <= upcoming_count;
  end

  // properties
  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      aq_one_exit : assert (!(arm_fire && cancel_valid));
      aq_no_underflow : assert (!exit_now || held != 8'd0);
      aq_capacity : assert (stored <= 8'd16 && arm_ready == (stored != 8'd16));
      aq_order : assert (!pick_exit || exit_tag == picked_tag_reg);
      aq_fire_time :
      assert (!(pick_exit && arm_fire) || (fire_ok_reg && fire_time_reg == picked_time_reg));
      aq_jump_cancel :
      assert (!(pick_exit && picked_jump_reg) || (cancel_valid && cancel_reason == `IPR_RR_TIMEJUMP));
      aq_late_reason :
      assert (!(pick_exit && cancel_valid && !picked_jump_reg) || cancel_reason == `IPR_RR_LATE);
    end
  end

  // induction helpers on the storage and the drain count
  wire [4:0] fill = dut.wr_ptr_reg - dut.rd_ptr_reg;
  wire [3:0] pick_slot = 4'(dut.rd_ptr_reg + pick_inside_ahead[3:0]);

  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      aq_fill : assert ({3'd0, fill} == stored);
      aq_drain : assert (dut.drain_reg <= fill);
      aq_drain_time : assert (dut.drain_reg == 5'd0 || since_jump_reg + {2'd0, dut.drain_reg} <= 7'd17);
      aq_picked_slot :
      assert (!pick_inside || (dut.tag_mem[pick_slot] == picked_tag_reg &&
                               dut.time_mem[pick_slot] == picked_time_reg));
      aq_picked_drain :
      assert (!pick_inside || (picked_jump_reg == ({3'd0, dut.drain_reg} > pick_inside_ahead)));
      aq_head_time :
      assert (dut.age_reg == 2'd0 || (fill != 5'd0 &&
                                      dut.head_time_reg == dut.time_mem[dut.rd_ptr_reg[3:0]]));
    end
  end

endmodule
