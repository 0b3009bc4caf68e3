module ipr_formal_fifo_env #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int AW    = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic [      7:0] pick_seed
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [     AW:0] count;

  ipr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // reset first, then at any time
  logic started = 1'b0;
  logic live_reg = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    live_reg <= rst_n && started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // a free value taken in the first cycle and held, which the optimiser
  // cannot fold as it would a register that only feeds itself
  logic [7:0] pick;

  always @(posedge clk) begin
    if (!started) pick <= pick_seed;
  end

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // one word of arbitrary position is followed through the fifo
  logic [7:0] pushed_reg;
  logic [7:0] popped_reg;
  logic [WIDTH-1:0] picked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg <= 8'd0;
      popped_reg <= 8'd0;
    end else begin
      if (push) begin
        pushed_reg <= pushed_reg + 8'd1;
        if (pushed_reg == pick) picked_reg <= in_data;
      end
      if (pop) popped_reg <= popped_reg + 8'd1;
    end
  end

  wire [7:0] held = pushed_reg - popped_reg;
  wire [7:0] pick_ahead = pick - popped_reg;
  wire pick_held = (pick_ahead < held);

  // properties
  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      fifo_count : assert (count == held[AW:0] && held <= DEPTH);
      fifo_valid : assert (out_valid == (count != 0));
      fifo_ready : assert (in_ready == (count != DEPTH));
      fifo_order : assert (!(pop && popped_reg == pick) || out_data == picked_reg);
    end
  end

  // induction helpers on the storage
  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      fifo_pointers : assert (AW'(dut.wr_ptr_reg - dut.rd_ptr_reg) == AW'(count));
      fifo_picked_word :
      assert (!pick_held || dut.mem[AW'(dut.rd_ptr_reg + pick_ahead[AW-1:0])] == picked_reg);
    end
  end

endmodule
