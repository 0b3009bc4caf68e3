module ipr_det_win_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        q_valid,
    input logic [15:0] q_num,
    input logic [15:0] q_den,
    input logic        saturate,
    input logic        u_valid,
    input logic [7:0]  u_index,
    input logic        take,
    input logic        in_flight,
    input logic        same_mode,
    input logic        back,
    input logic [10:0] back_bin,
    input logic [10:0] back_start,
    input logic [21:0] back_delay
);

  // the pipelined divider needs num < den, and n' <= d'/2 keeps the rounded quotient in the table
  a_div_operands: assert property (@(posedge clk) disable iff (!rst_n)
      q_valid && !saturate |-> q_num < q_den && q_den != 16'd0)
    else $error("interpolation divider operands out of range: %0d / %0d", q_num, q_den);

  a_bias_index: assert property (@(posedge clk) disable iff (!rst_n)
      u_valid |-> u_index <= 8'd128)
    else $error("bias table index %0d above 128", u_index);

  // the late stages read the held mode, so a profile of another mode waits for the pipeline to drain
  a_mode_held: assert property (@(posedge clk) disable iff (!rst_n)
      take && in_flight |-> same_mode)
    else $error("window stage took a profile of another mode with tokens in flight");

  // a peak moves back only from the first bin of its window, and never to a negative delay
  a_back_first_bin: assert property (@(posedge clk) disable iff (!rst_n)
      back |-> back_bin == back_start)
    else $error("peak of bin %0d moved back from a window starting at bin %0d",
                $sampled(back_bin), $sampled(back_start));

  a_back_delay: assert property (@(posedge clk) disable iff (!rst_n)
      back |-> !back_delay[21])
    else $error("peak moved back with a negative delay");

endmodule
