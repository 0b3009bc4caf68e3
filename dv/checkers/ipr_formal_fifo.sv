module ipr_formal_fifo_chk #(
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
  default disable iff (!rst_n);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // reference queue
  logic [WIDTH-1:0] words[$];
  int unsigned pops = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      if (pop && words.size() != 0) begin
        void'(words.pop_front());
        pops++;
      end
      if (push) words.push_back(in_data);
    end
  end

  int held;
  logic [WIDTH-1:0] head;

  always @(*) begin
    held = words.size();
    head = (held != 0) ? words[0] : '0;
  end

  f_fifo_count :
  assert property (count == held && count <= DEPTH);
  f_fifo_valid :
  assert property (out_valid == (count != 0));
  f_fifo_ready :
  assert property (in_ready == (count != DEPTH));
  f_fifo_order :
  assert property (pop |-> held != 0 && out_data == head);

endmodule

bind ipr_fifo ipr_formal_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
) u_formal_fifo_chk (.*);
