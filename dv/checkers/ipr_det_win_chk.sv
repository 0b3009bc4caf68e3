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
    input logic [3:0]  log2n,
    input logic        look_valid,
    input logic [10:0] look_start,
    input logic [10:0] look_end,
    input logic        look_wide,
    input logic [2047:0] start_bits,
    input logic [2047:0] end_bits,
    input logic        step_valid,
    input logic [2:0]  step,
    input logic [10:0] step_bin,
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

  // a peak moves back only from its window's first bin or the bin before it, and never to a
  // negative delay
  logic [10:0] bin_mask;
  assign bin_mask = (11'd1 << log2n) - 11'd1;

  a_back_first_bin: assert property (@(posedge clk) disable iff (!rst_n)
      back |-> back_bin == back_start || back_bin == ((back_start - 11'd1) & bin_mask))
    else $error("peak of bin %0d moved back from a window starting at bin %0d",
                $sampled(back_bin), $sampled(back_start));

  a_back_delay: assert property (@(posedge clk) disable iff (!rst_n)
      back |-> !back_delay[21])
    else $error("peak moved back with a negative delay");

  // A peak steps to the bin before the first bin only when that bin lies in no window, and to
  // the bin after the last bin only when that is the window's own end bin and no window starts
  // there. A bin lies in no window when the nearest boundary at or before it is an end bin
  // alone. The boundaries are read when the window issues, while its set is still held.
  function automatic bit outside(input logic [2047:0] starts, input logic [2047:0] ends,
                                 input int bin, input int size);
    for (int k = 0; k < size; k++) begin
      int b = (bin - k + size) % size;
      if (starts[b]) return 1'b0;
      if (ends[b]) return 1'b1;
    end
    return 1'b1;
  endfunction

  typedef struct packed {
    logic before_outside;
    logic after_outside;
    logic [10:0] before_bin;
    logic [10:0] end_bin;
  } expect_t;

  expect_t pending[$];
  expect_t due;

  always_comb due = pending.size() > 0 ? pending[0] : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (step_valid && pending.size() > 0) void'(pending.pop_front());
      if (look_valid) begin
        automatic int size = 1 << log2n;
        automatic int prior = (int'(look_start) + size - 1) % size;
        pending.push_back('{
            before_outside: outside(start_bits, end_bits, prior, size),
            after_outside: !look_wide && end_bits[look_end] && !start_bits[look_end],
            before_bin: 11'(prior),
            end_bin: look_end
        });
      end
    end
  end

  a_step_before_outside: assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step[0] |-> due.before_outside && step_bin == due.before_bin)
    else $error("peak stepped to bin %0d before a first bin, which lies in a window or is not bin %0d",
                $sampled(step_bin), $sampled(due.before_bin));

  a_step_after_outside: assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step[1] |-> due.after_outside && step_bin == due.end_bin)
    else $error("peak stepped to bin %0d after a last bin, which lies in a window or is not the end bin %0d",
                $sampled(step_bin), $sampled(due.end_bin));

  a_step_one_side: assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> !(step[0] && step[1]) && (step[2] -> (step[0] || step[1])))
    else $error("peak stepped to both sides, or split a gap without a step");

  c_step_before: cover property (@(posedge clk) disable iff (!rst_n) step_valid && step[0]);
  c_step_after: cover property (@(posedge clk) disable iff (!rst_n) step_valid && step[1]);
  c_step_gap: cover property (@(posedge clk) disable iff (!rst_n) step_valid && step[2]);

endmodule
