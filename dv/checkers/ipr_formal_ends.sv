module ipr_formal_ends_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tm_jump,
    input logic        arm_fire,
    input logic        cancel_valid,
    input logic        end_push,
    input logic [31:0] end_value,
    input logic [ 4:0] end_wr,
    input logic [ 4:0] end_rd,
    input logic [31:0] armed_end
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire exit_now = arm_fire || cancel_valid;
  wire [4:0] end_fill = end_wr - end_rd;

  // reference queue of ends, an entry leaving when its exit is seen
  logic [31:0] ends[$];
  logic [31:0] head;
  int held;
  int unsigned fires = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ends.delete();
    end else begin
      if (exit_now && ends.size() != 0) begin
        void'(ends.pop_front());
        if (arm_fire) fires++;
      end
      if (end_push) ends.push_back(end_value);
    end
  end

  always @(*) begin
    held = ends.size();
    head = (held != 0) ? ends[0] : '0;
  end

  f_ae_fill :
  assert property (end_fill <= 5'd16 && int'(end_fill) == held);
  f_ae_overflow :
  assert property (end_push && end_fill == 5'd16 |-> exit_now);
  f_ae_underflow :
  assert property (exit_now |-> held != 0);
  f_ae_one_exit :
  assert property (!(arm_fire && cancel_valid));
  f_ae_fire_not_at_jump :
  assert property (!(arm_fire && tm_jump));
  f_ae_armed_end :
  assert property (arm_fire |=> armed_end == $past(head));

  // a run that never fired checked nothing
  final begin
    if (fires == 0) $error("no arm_fire seen, so f_ae_armed_end was never checked");
    else $display("ends checker: %0d fires", fires);
  end

endmodule

module ipr_formal_ends_age_chk (
    input logic clk,
    input logic rst_n,
    input logic arm_valid,
    input logic arm_ready,
    input logic arm_fire,
    input logic cancel_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire push = arm_valid && arm_ready;
  wire exit_now = arm_fire || cancel_valid;

  // push cycle of every entry, leaving with its exit
  longint unsigned cycle = 0;
  longint unsigned pushed_at[$];
  longint unsigned head;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pushed_at.delete();
    end else begin
      if (exit_now && pushed_at.size() != 0) void'(pushed_at.pop_front());
      if (push) pushed_at.push_back(cycle);
    end
  end

  always @(*) head = (pushed_at.size() != 0) ? pushed_at[0] : cycle;

  // a fire leaves the queue at least three cycles after the write
  f_ae_fire_age :
  assert property (arm_fire |-> cycle - head >= 4);

endmodule
