module ipr_formal_armq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        round_next,
    input logic        jump_next,
    input logic [31:0] upcoming_count,
    input logic        arm_valid,
    input logic        arm_ready,
    input logic [ 3:0] arm_tag,
    input logic [31:0] arm_time,
    input logic        arm_fire,
    input logic [ 3:0] arm_fire_tag,
    input logic        cancel_valid,
    input logic [ 3:0] cancel_tag,
    input logic [ 3:0] cancel_reason
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef struct packed {
    logic [3:0]  tag;
    logic [31:0] time_value;
    logic        jumped;
  } entry_t;

  wire push = arm_valid && arm_ready;
  wire exit_now = arm_fire || cancel_valid;
  wire jump = round_next && jump_next;

  // reference queue, an entry leaving when its output is seen
  entry_t entries[$];
  int unsigned exits = 0;
  int unsigned fires = 0;
  int unsigned jump_cancels = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      entries.delete();
    end else begin
      if (exit_now && entries.size() != 0) begin
        void'(entries.pop_front());
        exits++;
        if (arm_fire) fires++;
        if (cancel_valid && cancel_reason == 4'd8) jump_cancels++;
      end
      if (jump) begin
        foreach (entries[i]) entries[i].jumped = 1'b1;
      end
      if (push) entries.push_back('{arm_tag, arm_time, jump});
    end
  end

  int held;
  entry_t head;

  always @(*) begin
    held = entries.size();
    head = (held != 0) ? entries[0] : '0;
  end

  // an output seen now was popped in the previous cycle
  wire [31:0] stored = held - exit_now;

  f_aq_one_exit :
  assert property (!(arm_fire && cancel_valid));
  f_aq_no_underflow :
  assert property (exit_now |-> held != 0);
  f_aq_capacity :
  assert property (stored <= 16 && arm_ready == (stored != 16));
  f_aq_order :
  assert property (exit_now |-> (arm_fire ? arm_fire_tag : cancel_tag) == head.tag);
  f_aq_fire_time :
  assert property (arm_fire |-> $past(round_next && !jump_next) && $past(upcoming_count) == head.time_value);
  f_aq_jump_cancel :
  assert property (exit_now && head.jumped |-> cancel_valid && cancel_reason == 4'd8);
  f_aq_late_reason :
  assert property (cancel_valid && !head.jumped |-> cancel_reason == 4'd3);

endmodule

bind ipr_tm_arm_queue ipr_formal_armq_chk u_formal_armq_chk (.*);
