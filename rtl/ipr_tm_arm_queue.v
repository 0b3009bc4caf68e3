`include "ipr_defs.vh"

module ipr_tm_arm_queue (
    input wire clk,
    input wire rst_n,

    // time base
    input wire                   round_next,
    input wire                   phase_last,
    input wire                   realign_pending,
    input wire                   jump_next,
    input wire [`IPR_TIME_W-1:0] upcoming_count,
    input wire [`IPR_TIME_W-1:0] count_plus1,

    // admission
    input  wire                   arm_valid,
    output wire                   arm_ready,
    input  wire [ `IPR_TAG_W-1:0] arm_tag,
    input  wire [`IPR_TIME_W-1:0] arm_time,

    // arming and cancelling
    output reg                     arm_fire,
    output reg [   `IPR_TAG_W-1:0] arm_fire_tag,
    output reg                     cancel_valid,
    output reg [   `IPR_TAG_W-1:0] cancel_tag,
    output reg [`IPR_REASON_W-1:0] cancel_reason
);

  localparam TW = `IPR_TAG_W;
  localparam TIME_W = `IPR_TIME_W;
  localparam DEPTH = 16;
  localparam PTR_W = 5;
  localparam [1:0] STABLE_AGE = 2'd3;

  reg [TW-1:0] tag_mem[0:DEPTH-1];
  reg [TIME_W-1:0] time_mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] drain_reg;
  reg [TIME_W-1:0] head_time_reg;
  reg [1:0] age_reg;
  reg [TIME_W-1:0] diff_reg;
  reg late_reg;

  wire [PTR_W-1:0] fill = wr_ptr_reg - rd_ptr_reg;
  wire empty = (fill == {PTR_W{1'b0}});
  wire full = (fill == DEPTH[PTR_W-1:0]);
  wire push = arm_valid & ~full;
  wire draining = (drain_reg != {PTR_W{1'b0}});
  wire head_ready = ~empty & (age_reg == STABLE_AGE);
  wire [TW-1:0] rd_tag = tag_mem[rd_ptr_reg[3:0]];

  // decisions
  wire                fire_now = head_ready & ~draining & round_next & ~jump_next &
                                   (upcoming_count == head_time_reg);
  wire late_now = head_ready & ~draining & ~fire_now & phase_last & ~realign_pending & late_reg;
  wire drain_now = ~empty & draining;
  wire pop = fire_now | late_now | drain_now;

  reg [PTR_W-1:0] drain_next;

  assign arm_ready = ~full;

  // storage
  always @(posedge clk) begin
    if (push) begin
      tag_mem[wr_ptr_reg[3:0]]  <= arm_tag;
      time_mem[wr_ptr_reg[3:0]] <= arm_time;
    end
  end

  always @(*) begin
    drain_next = drain_reg;
    if (round_next & jump_next) begin
      drain_next = fill + {{(PTR_W - 1) {1'b0}}, push};
    end else if (drain_now) begin
      drain_next = drain_reg - 1'b1;
    end
  end

  // pointers and control
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      drain_reg     <= {PTR_W{1'b0}};
      age_reg       <= 2'd0;
      arm_fire      <= 1'b0;
      arm_fire_tag  <= {TW{1'b0}};
      cancel_valid  <= 1'b0;
      cancel_tag    <= {TW{1'b0}};
      cancel_reason <= `IPR_RR_NONE;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      drain_reg <= drain_next;

      if (pop | empty) begin
        age_reg <= 2'd0;
      end else if (age_reg != STABLE_AGE) begin
        age_reg <= age_reg + 1'b1;
      end

      arm_fire     <= fire_now;
      arm_fire_tag <= rd_tag;
      cancel_valid <= late_now | drain_now;
      cancel_tag   <= rd_tag;
      if (drain_now) begin
        cancel_reason <= `IPR_RR_TIMEJUMP;
      end else begin
        cancel_reason <= `IPR_RR_LATE;
      end
    end
  end

  // head and lateness, two stages behind the pointer
  always @(posedge clk) begin
    head_time_reg <= time_mem[rd_ptr_reg[3:0]];
    diff_reg      <= head_time_reg - count_plus1;
    late_reg      <= diff_reg[TIME_W-1];
  end

endmodule
