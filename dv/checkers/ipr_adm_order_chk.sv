module ipr_adm_order_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tm_jump,
    input logic [31:0] tm_count,
    input logic        arm_fire,
    input logic        cancel_valid,
    input logic        end_push,
    input logic [ 4:0] end_wr,
    input logic [ 4:0] end_rd,
    input logic        order_valid,
    input logic [31:0] order_end,
    input logic        armed_valid,
    input logic [31:0] armed_end
);

  localparam logic [31:0] AHEAD_MAX = 32'h4000_0000;

  wire [4:0] fill = end_wr - end_rd;
  wire [31:0] order_ahead = order_end - tm_count;
  wire [31:0] armed_ahead = armed_end - tm_count;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // end queue follows the arm queue
  a_end_fill :
  assert property (fill <= 5'd16);
  a_end_overflow :
  assert property (end_push && fill == 5'd16 |-> arm_fire || cancel_valid);
  a_end_underflow :
  assert property (arm_fire || cancel_valid |-> fill != 5'd0);
  a_fire_or_cancel :
  assert property (!(arm_fire && cancel_valid));

  // the armed end is taken before the jump uses it
  a_fire_not_at_jump :
  assert property (!(arm_fire && tm_jump));

  // a live reference is less than 2^30 ahead of the count, and one that
  // falls behind is dropped in the next cycle
  a_order_range :
  assert property (order_valid |-> order_ahead < AHEAD_MAX || order_ahead[31]);
  a_armed_range :
  assert property (armed_valid |-> armed_ahead < AHEAD_MAX || armed_ahead[31]);
  a_order_not_stale :
  assert property (order_valid && order_ahead[31] |=> !order_valid || $past(tm_jump) ||
      $past(end_push));
endmodule
