module ipr_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = $clog2(DEPTH)
) (
    // register fifo, depth a power of two, first word fall-through
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [     AW:0] count
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [AW-1:0] wr_ptr_reg;
  reg [AW-1:0] rd_ptr_reg;
  reg [AW:0] count_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg  <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= in_data;
    end
  end

  assign in_ready  = !count_reg[AW];
  assign out_valid = (count_reg != {(AW + 1) {1'b0}});
  assign out_data  = mem[rd_ptr_reg];
  assign count     = count_reg;

endmodule
