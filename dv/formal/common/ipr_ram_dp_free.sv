// read data is left free, so a proof that passes holds for any ram contents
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

  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign rd_data = any_data;

endmodule
