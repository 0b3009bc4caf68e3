`include "ipr_defs.vh"

module ipr_slot_timer (
    input wire clk,
    input wire rst_n,

    // slot strobe
    input wire                   slot_strobe,
    input wire [ `IPR_SFN_W-1:0] slot_sfn,
    input wire [`IPR_SLOT_W-1:0] slot_num,

    // time base
    output reg                           tm_locked,
    output reg                           tm_strobe,
    output reg                           tm_jump,
    output reg                           tm_round,
    output reg [       `IPR_PHASE_W-1:0] tm_phase,
    output reg [        `IPR_TIME_W-1:0] tm_count,
    output reg [         `IPR_SFN_W-1:0] tm_sfn,
    output reg [        `IPR_SLOT_W-1:0] tm_slot,
    output reg [ `IPR_SLOT_SAMPLE_W-1:0] tm_sample,
    output reg [`IPR_FRAME_SAMPLE_W-1:0] tm_fsample,
    output reg                           ev_strobe_err,

    // arm queue
    input  wire                     arm_valid,
    output wire                     arm_ready,
    input  wire [   `IPR_TAG_W-1:0] arm_tag,
    input  wire [  `IPR_TIME_W-1:0] arm_time,
    output wire                     arm_fire,
    output wire [   `IPR_TAG_W-1:0] arm_fire_tag,
    output wire                     cancel_valid,
    output wire [   `IPR_TAG_W-1:0] cancel_tag,
    output wire [`IPR_REASON_W-1:0] cancel_reason
);

  localparam TIME_W = `IPR_TIME_W;
  localparam [`IPR_SLOT_SAMPLE_W-1:0] SLOT_SAMPLES = 16'd61440;
  localparam [`IPR_FRAME_SAMPLE_W-1:0] FRAME_SAMPLES = 21'd1228800;
  localparam [`IPR_SLOT_W-1:0] SLOTS_PER_FRAME = 5'd20;
  localparam PERIOD_W = 18;
  localparam [PERIOD_W-1:0] PERIOD_LAST = 18'd245759;
  localparam [PERIOD_W-1:0] PERIOD_MAX = {PERIOD_W{1'b1}};
  localparam WAIT_W = 7;
  // the strobe's slot is consumed from 64 clocks after the strobe
  localparam [WAIT_W-1:0] REALIGN_WAIT = 7'd63;
  localparam [`IPR_PHASE_W-1:0] PHASE_LAST = 2'd3;

  // strobe capture
  reg [`IPR_SFN_W-1:0] strobe_sfn_reg;
  reg [`IPR_SLOT_W-1:0] strobe_slot_reg;
  reg pending_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg pend_jump_reg;
  reg pend_err_reg;
  reg have_prev_reg;
  reg [`IPR_SFN_W-1:0] prev_sfn_reg;
  reg [`IPR_SLOT_W-1:0] prev_slot_reg;
  reg [PERIOD_W-1:0] period_reg;

  // start count of the announced slot
  reg [`IPR_FRAME_SAMPLE_W-1:0] slot_start_reg;
  reg [`IPR_FRAME_SAMPLE_W-1:0] fsample0_reg;

  reg [TIME_W-1:0] count_plus1_reg;

  wire [`IPR_SFN_W-1:0] succ_sfn = (prev_slot_reg == SLOTS_PER_FRAME - 1'b1) ?
                                   prev_sfn_reg + 1'b1 : prev_sfn_reg;
  wire [`IPR_SLOT_W-1:0] succ_slot = (prev_slot_reg == SLOTS_PER_FRAME - 1'b1) ? 5'd0 : prev_slot_reg + 1'b1;
  wire off_period = have_prev_reg & (period_reg != PERIOD_LAST);
  wire not_successor = have_prev_reg & ((slot_sfn != succ_sfn) | (slot_num != succ_slot));

  wire realign_go = pending_reg & (wait_reg == 7'd1);
  wire near_realign = pending_reg & (wait_reg >= 7'd2) & (wait_reg <= 7'd4);
  wire natural_round = (tm_phase == PHASE_LAST) & ~near_realign;
  wire round_next = realign_go | natural_round;
  wire [TIME_W-1:0] upcoming_count = count_plus1_reg;
  wire jump_next = realign_go & pend_jump_reg;

  // strobe checks and realign countdown
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg     <= 1'b0;
      wait_reg        <= {WAIT_W{1'b0}};
      pend_jump_reg   <= 1'b0;
      pend_err_reg    <= 1'b0;
      have_prev_reg   <= 1'b0;
      prev_sfn_reg    <= 10'd0;
      prev_slot_reg   <= 5'd0;
      period_reg      <= {PERIOD_W{1'b0}};
      strobe_sfn_reg  <= 10'd0;
      strobe_slot_reg <= 5'd0;
    end else begin
      if (slot_strobe) begin
        pending_reg     <= 1'b1;
        wait_reg        <= REALIGN_WAIT;
        pend_jump_reg   <= off_period | not_successor;
        pend_err_reg    <= off_period;
        have_prev_reg   <= 1'b1;
        prev_sfn_reg    <= slot_sfn;
        prev_slot_reg   <= slot_num;
        strobe_sfn_reg  <= slot_sfn;
        strobe_slot_reg <= slot_num;
        period_reg      <= {PERIOD_W{1'b0}};
      end else begin
        if (realign_go) begin
          pending_reg <= 1'b0;
        end
        if (pending_reg) begin
          wait_reg <= wait_reg - 1'b1;
        end
        if (period_reg != PERIOD_MAX) begin
          period_reg <= period_reg + 1'b1;
        end
      end
    end
  end

  // frame position of sample 0 of the announced slot
  always @(posedge clk) begin
    slot_start_reg <= {strobe_slot_reg, 16'd0} - {4'd0, strobe_slot_reg, 12'd0};
    fsample0_reg   <= slot_start_reg;
  end

  always @(posedge clk) begin
    count_plus1_reg <= tm_count + 1'b1;
  end

  // rounds and time
  always @(posedge clk) begin
    if (!rst_n) begin
      tm_locked     <= 1'b0;
      tm_strobe     <= 1'b0;
      tm_jump       <= 1'b0;
      tm_round      <= 1'b0;
      tm_phase      <= 2'd0;
      tm_count      <= {TIME_W{1'b0}};
      tm_sfn        <= 10'd0;
      tm_slot       <= 5'd0;
      tm_sample     <= 16'd0;
      tm_fsample    <= 21'd0;
      ev_strobe_err <= 1'b0;
    end else begin
      tm_strobe     <= realign_go;
      tm_jump       <= jump_next;
      ev_strobe_err <= realign_go & pend_err_reg;
      tm_round      <= round_next;

      if (slot_strobe & off_period) begin
        tm_locked <= 1'b0;
      end else if (realign_go) begin
        tm_locked <= 1'b1;
      end

      if (round_next) begin
        tm_phase <= 2'd0;
      end else if (tm_phase != PHASE_LAST) begin
        tm_phase <= tm_phase + 1'b1;
      end

      // the count runs on through a realignment, only the labels move
      if (realign_go) begin
        tm_count   <= count_plus1_reg;
        tm_sfn     <= strobe_sfn_reg;
        tm_slot    <= strobe_slot_reg;
        tm_sample  <= 16'd0;
        tm_fsample <= fsample0_reg;
      end else if (natural_round) begin
        tm_count <= count_plus1_reg;
        if (tm_fsample == FRAME_SAMPLES - 1'b1) begin
          tm_fsample <= 21'd0;
        end else begin
          tm_fsample <= tm_fsample + 1'b1;
        end
        if (tm_sample == SLOT_SAMPLES - 1'b1) begin
          tm_sample <= 16'd0;
          if (tm_slot == SLOTS_PER_FRAME - 1'b1) begin
            tm_slot <= 5'd0;
            tm_sfn  <= tm_sfn + 1'b1;
          end else begin
            tm_slot <= tm_slot + 1'b1;
          end
        end else begin
          tm_sample <= tm_sample + 1'b1;
        end
      end
    end
  end

  ipr_tm_arm_queue u_arm_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .round_next     (round_next),
      .phase_last     (tm_phase == PHASE_LAST),
      .realign_pending(pending_reg),
      .jump_next      (jump_next),
      .upcoming_count (upcoming_count),
      .count_plus1    (count_plus1_reg),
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

endmodule
