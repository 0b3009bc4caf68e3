module ipr_ctrl_fetch_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 39:0] m_axi_araddr,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_rlast,
    input logic         desc_valid,
    input logic         desc_ready,
    input logic [127:0] desc_data,
    input logic         desc_last,
    input logic [ 15:0] desc_index,
    input logic [  1:0] burst_count_reg,
    input logic [  7:0] alloc_ptr_reg,
    input logic [  7:0] wr_ptr_reg,
    input logic [  7:0] commit_ptr_reg,
    input logic [  7:0] rd_ptr_reg,
    input logic [  2:0] idx_count_reg,
    input logic [  5:0] rd_beat_reg,
    input logic         rd_inflight_reg,
    input logic [  5:0] out_beat_reg,
    input logic [  2:0] drop_count_reg,
    input logic [  2:0] out_count,
    input logic         cfg_qreset,
    input logic         soft_stop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // request and descriptor handshakes, where a queue reset withdraws a
  // descriptor that admission has not started
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr));
  a_desc_hold :
  assert property (desc_valid && !desc_ready && !cfg_qreset |=> desc_valid && $stable(
      desc_data
  ) && $stable(
      desc_last
  ) && $stable(
      desc_index
  ));

  // at most two bursts, and beats only for a burst that was requested
  a_bursts :
  assert property (burst_count_reg <= 2);
  a_beat_owned :
  assert property (m_axi_rvalid && m_axi_rready |-> burst_count_reg != 0);
  a_no_new_request :
  assert property (soft_stop && !m_axi_arvalid |=> !m_axi_arvalid);

  // ram pointers stay ordered and within the depth
  a_reserve :
  assert property (8'(alloc_ptr_reg - rd_ptr_reg) <= 8'd128);
  a_order_wr :
  assert property (8'(alloc_ptr_reg - wr_ptr_reg) <= 8'(alloc_ptr_reg - rd_ptr_reg));
  a_order_commit :
  assert property (8'(wr_ptr_reg - commit_ptr_reg) <= 8'(wr_ptr_reg - rd_ptr_reg));
  // a third complete descriptor fits only once four beats of the first have
  // left the ram
  a_index_fifo :
  assert property (idx_count_reg <= 3'd3);
  a_index_third :
  assert property (idx_count_reg == 3'd3 |-> rd_beat_reg >= 6'd4);

  // flushed beats wait only behind the open descriptor and are never shown
  a_drop_bound :
  assert property (drop_count_reg <= 3'(out_count + 3'(rd_inflight_reg)));
  a_drop_hidden :
  assert property (drop_count_reg != 0 && out_beat_reg == 0 |-> !desc_valid);
  a_queue_reset_open :
  assert property (cfg_qreset && out_beat_reg == 0 && !(desc_valid && desc_ready) |=> !desc_valid);

  // output fifo never overflows
  a_out_room :
  assert property (rd_inflight_reg |-> ipr_desc_fetch.u_out.in_ready);

  // 44 beats a descriptor, one index for all of them
  int beat;
  logic [15:0] index;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
    end else if (desc_valid && desc_ready) begin
      if (beat != 0) begin
        a_index_held : assert (desc_index == index);
      end
      index <= desc_index;
      a_last_place : assert (desc_last == (beat == 43));
      beat <= desc_last ? 0 : beat + 1;
    end
  end

  int rbeat;
  always @(posedge clk) begin
    if (!rst_n) begin
      rbeat <= 0;
    end else if (m_axi_rvalid && m_axi_rready) begin
      a_rlast_place : assert (m_axi_rlast == (rbeat == 43));
      rbeat <= m_axi_rlast ? 0 : rbeat + 1;
    end
  end

endmodule

bind ipr_desc_fetch ipr_ctrl_fetch_chk u_ctrl_fetch_chk (.*);
