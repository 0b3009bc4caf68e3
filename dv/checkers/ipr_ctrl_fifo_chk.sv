module ipr_ctrl_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int AW    = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [     AW:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_depth :
  assert property (count <= DEPTH);
  a_valid :
  assert property (out_valid == (count != 0));
  a_ready :
  assert property (in_ready == (count != DEPTH));
  a_head_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // words leave in the order they entered
  logic [WIDTH-1:0] words[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      if (out_valid && out_ready) begin
        a_underflow : assert (words.size() != 0);
        if (words.size() != 0) begin
          a_order : assert (out_data == words[0]);
          void'(words.pop_front());
        end
      end
      if (in_valid && in_ready) words.push_back(in_data);
    end
  end

endmodule

bind ipr_fifo ipr_ctrl_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
) u_ctrl_fifo_chk (.*);
