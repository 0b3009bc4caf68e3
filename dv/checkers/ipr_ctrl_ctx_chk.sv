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
    input logic [ 3:0] done_tag,
    input logic [15:0] st_done,
    input logic [15:0] st_bad,
    input logic [63:0] st_reason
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
  a_cancel_busy :
  assert property (cancel_valid |-> busy_reg[cancel_tag]);
  a_done_busy :
  assert property (done_set |-> busy_reg[done_tag]);
  a_offer_free :
  assert property (free_valid |-> !busy_reg[free_tag]);

  // a stream mark can name a context that was freed once its records were written,
  // and such a mark leaves the context as it was
  logic       free_mark;
  logic [3:0] mark_tag;
  logic       mark_done;
  logic       mark_bad;
  logic [3:0] mark_reason;

  always_ff @(posedge clk) begin
    free_mark   <= rst_n && bad_set && !busy_reg[bad_tag];
    mark_tag    <= bad_tag;
    mark_done   <= st_done[bad_tag];
    mark_bad    <= st_bad[bad_tag];
    mark_reason <= st_reason[4*bad_tag+:4];
  end

  a_free_mark :
  assert property (free_mark |-> st_done[mark_tag] == mark_done && st_bad[mark_tag] == mark_bad &&
                   st_reason[4*mark_tag+:4] == mark_reason);

endmodule

bind ipr_ctx_table ipr_ctrl_ctx_chk u_ctrl_ctx_chk (.*);
