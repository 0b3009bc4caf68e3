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
