module ipr_corr_profile_chk #(
    parameter int PW = 32,
    parameter int AW = 11
) (
    input logic          clk,
    input logic          rst_n,
    input logic          fin_wr_en,
    input logic [AW-1:0] fin_wr_addr,
    input logic          pb_rd_en_reg,
    input logic [AW-1:0] pb_rd_addr_reg,
    input logic          rsv_valid,
    input logic [  31:0] rsv_mask,
    input logic          pf_done,
    input logic          rsv_head_valid,
    input logic [  31:0] busy_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // final words go only to claimed blocks, and the detector reads only those
  a_final_claimed :
  assert property (fin_wr_en |-> busy_reg[fin_wr_addr[AW-1:6]])
  else $error("final word %0d written outside a claimed block", fin_wr_addr);
  a_detector_claimed :
  assert property (pb_rd_en_reg |-> busy_reg[pb_rd_addr_reg[AW-1:6]])
  else $error("detector reads word %0d of a released block", pb_rd_addr_reg);

  // a block is claimed once at a time, and done follows a claim
  a_single_claim :
  assert property (rsv_valid |-> (rsv_mask & busy_reg) == 32'd0);
  a_done_known :
  assert property (pf_done |-> rsv_head_valid);

endmodule

bind ipr_prof_buf ipr_corr_profile_chk #(
    .PW(PW),
    .AW(AW)
) u_corr_profile_chk (.*);
