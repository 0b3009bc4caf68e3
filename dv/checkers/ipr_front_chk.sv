module ipr_front_ingest_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] s_axis_rx_tready,
    input logic       soft_stop,
    input logic       tm_round,
    input logic       ing_valid,
    input logic [1:0] ing_phase
);

  // tready follows the reset and the soft reset
  a_tready_reset :
  assert property (@(posedge clk) s_axis_rx_tready == {8{rst_n && !soft_stop}});

  // lanes run through the four phases after every round
  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid && ing_phase != 2'd3 |=> ing_valid && ing_phase == $past(ing_phase) + 2'd1);

  a_round_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tm_round |=> !tm_round [* 3]);

endmodule

module ipr_front_buffer_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] wr_ptr_reg,
    input logic [5:0] rd_ptr_reg,
    input logic       round_pop,
    input logic       smp_bad,
    input logic [1:0] state_reg
);

  wire [5:0] fill = wr_ptr_reg - rd_ptr_reg;

  // never more than the buffer holds, and no read of an empty buffer
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= 6'd32);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) round_pop |-> fill != 6'd0);

  // a sample taken at a round is good only in the aligned state
  a_good_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) round_pop |=> !smp_bad && state_reg == 2'd2);

endmodule

module ipr_front_arm_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tm_round,
    input logic       arm_valid,
    input logic       arm_ready,
    input logic [3:0] arm_tag,
    input logic [31:0] arm_time,
    input logic       arm_fire,
    input logic       cancel_valid
);

  // admission holds a refused push
  a_arm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_valid && !arm_ready |=> arm_valid && $stable(arm_tag) && $stable(arm_time));

  a_fire_round :
  assert property (@(posedge clk) disable iff (!rst_n) arm_fire |-> tm_round);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(arm_fire && cancel_valid));

endmodule

// the slot timer and the buffers are bound only where the test elaborates them
bind ipr_stream_ingest ipr_front_ingest_chk u_front_ingest_chk (.*);
bind ipr_ing_stream ipr_front_buffer_chk u_front_buffer_chk (.*);
bind ipr_slot_timer ipr_front_arm_chk u_front_arm_chk (.*);
