// one word of free address is stored, every other address reads free data
module ipr_ram_dp #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  // the job script turns track_addr into a free constant, because the
  // front end drops the anyconst attribute
  (* anyconst *) wire [AW-1:0] track_addr;
  (* anyseq *) wire [WIDTH-1:0] any_data;

  logic [WIDTH-1:0] track_word;
  logic [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en && wr_addr == track_addr) begin
      track_word <= wr_data;
    end
    if (rd_en) begin
      rd_data_reg <= (rd_addr == track_addr) ? track_word : any_data;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
