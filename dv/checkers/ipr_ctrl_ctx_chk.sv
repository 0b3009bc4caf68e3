module ipr_ctrl_ctx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] busy_reg,
    input logic        free_valid,
    input logic [ 3:0] free_tag,
    input logic        wr,
    input logic [ 3:0] wr_tag,
    input logic        rel_valid,
    input logic [ 3:0] rel_tag,
    input logic        arm_fire,
    input logic [ 3:0] arm_tag,
    input logic        bad_set,
    input logic [ 3:0] bad_tag,
    input logic        cancel_valid,
    input logic [ 3:0] cancel_tag,
    input logic        done_set,
    input logic [ 3:0] done_tag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // allocation takes a free tag, every other request names a held context
  a_alloc_free :
  assert property (wr |-> !busy_reg[wr_tag]);
  a_rel_busy :
  assert property (rel_valid |-> busy_reg[rel_tag]);
  a_arm_busy :
  assert property (arm_fire |-> busy_reg[arm_tag]);
  a_bad_busy :
  assert property (bad_set |-> busy_reg[bad_tag]);
  a_cancel_busy :
  assert property (cancel_valid |-> busy_reg[cancel_tag]);
  a_done_busy :
  assert property (done_set |-> busy_reg[done_tag]);
  a_offer_free :
  assert property (free_valid |-> !busy_reg[free_tag]);

endmodule

bind ipr_ctx_table ipr_ctrl_ctx_chk u_ctrl_ctx_chk (.*);
