module ipr_corr_combiner_chk #(
    parameter int AW   = 11,
    parameter int PF_W = 86
) (
    input logic          clk,
    input logic          rst_n,
    input logic          acc_rd_en,
    input logic [AW-1:0] acc_rd_addr,
    input logic          ix_valid,
    input logic          ix_first,
    input logic          ix_last,
    input logic          c10_end_reg,
    input logic [   5:0] announce_count,
    input logic          pf_valid,
    input logic          pf_ready,
    input logic [PF_W-1:0] pf_out
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // announcements never overflow their queue
  a_announce_room :
  assert property (c10_end_reg |-> announce_count < 6'd32);

  // an announcement is held until taken
  a_pf_hold :
  assert property (pf_valid && !pf_ready |=> pf_valid && $stable(pf_out));

  // jobs arrive whole
  logic in_job;
  always @(posedge clk) begin
    if (!rst_n) in_job <= 1'b0;
    else if (ix_valid) in_job <= !ix_last;
  end
  a_job_first :
  assert property (ix_valid |-> ix_first == !in_job);

  // a running sum is read only after the update of the same word has been
  // written, which takes six cycles from the read in c0
  logic [AW-1:0] history_addr [6];
  logic          history_valid[6];
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (history_valid[i]) history_valid[i] <= 1'b0;
    end else begin
      if (acc_rd_en) begin
        for (int i = 0; i < 6; i++) begin
          a_rmw_hazard :
          assert (!(history_valid[i] && history_addr[i] == acc_rd_addr))
          else $error("running sum %0d read while its update is in flight", acc_rd_addr);
        end
      end
      history_valid[0] <= ix_valid;
      history_addr[0]  <= acc_rd_addr;
      for (int i = 1; i < 6; i++) begin
        history_valid[i] <= history_valid[i-1];
        history_addr[i]  <= history_addr[i-1];
      end
    end
  end

endmodule

bind ipr_combiner ipr_corr_combiner_chk #(
    .AW  (AW),
    .PF_W(PF_W)
) u_corr_combiner_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .acc_rd_en     (acc_rd_en),
    .acc_rd_addr   (acc_rd_addr),
    .ix_valid      (ix_valid),
    .ix_first      (ix_first),
    .ix_last       (ix_last),
    .c10_end_reg   (c10_end_reg),
    .announce_count(u_announce.count),
    .pf_valid      (pf_valid),
    .pf_ready      (pf_ready),
    .pf_out        (pf_out)
);
