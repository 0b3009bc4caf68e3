module ipr_ctrl_writer_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 39:0] m_axi_awaddr,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         soft_stop,
    input logic [  1:0] out_count_reg,
    input logic         beat_valid_reg,
    input logic         w_in_ready,
    input logic         launch,
    input logic         prep_valid,
    input logic         gen_active_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // write channel handshakes
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  a_b_owned :
  assert property (m_axi_bvalid && m_axi_bready |-> out_count_reg != 0);

  // bursts, launches and soft stop
  a_two_bursts :
  assert property (out_count_reg <= 2);
  a_launch_stop :
  assert property (launch |-> !soft_stop && !gen_active_reg && prep_valid);

  // w fifo has room by credit
  a_w_room :
  assert property (beat_valid_reg |-> w_in_ready);

  // 34 beats a record
  int beat;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      a_wlast_place : assert (m_axi_wlast == (beat == 33));
      beat <= m_axi_wlast ? 0 : beat + 1;
    end
  end

endmodule

module ipr_ctrl_writer_store_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] credit_reg,
    input logic [3:0] free_head_reg,
    input logic [3:0] free_tail_reg,
    input logic       r_open,
    input logic       slot_return,
    input logic       r_valid_reg,
    input logic       f_valid_reg,
    input logic       pair_write,
    input logic       pair_close
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the end of a frequency occasion never meets a result, so the beat that
  // closes a pair and the flush of a half row have the port to themselves
  a_fo_end_alone :
  assert property (!(f_valid_reg && r_valid_reg));
  a_pair_one_write :
  assert property (!(pair_write && pair_close));

  // slot credit and the free list: a slot is only taken when one is free
  int free_slots;
  always @(posedge clk) begin
    if (!rst_n) begin
      free_slots <= 16;
    end else begin
      free_slots <= free_slots - r_open + slot_return;
      a_credit : assert (credit_reg <= free_slots);
      a_free_count : assert (free_slots >= 0 && free_slots <= 16);
      a_pop_nonempty : assert (!r_open || free_slots > 0);
      a_list_order : assert (4'(free_tail_reg - free_head_reg) == 4'(free_slots));
    end
  end

endmodule

module ipr_ctrl_writer_queue_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] tok_wr_reg,
    input logic [5:0] tok_rd_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // token queue never overflows
  a_tok_depth :
  assert property (6'(tok_wr_reg - tok_rd_reg) <= 6'd32);

endmodule

bind ipr_rw_issue ipr_ctrl_writer_chk u_ctrl_writer_chk (.*);
bind ipr_rw_store ipr_ctrl_writer_store_chk u_ctrl_writer_store_chk (.*);
bind ipr_rw_queue ipr_ctrl_writer_queue_chk u_ctrl_writer_queue_chk (.*);
