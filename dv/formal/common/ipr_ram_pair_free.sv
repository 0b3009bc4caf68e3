// read data is left free, so a proof that passes holds for any ram contents
module ipr_ram_pair #(
    parameter        DEPTH    = 2048,
    parameter        WIDTH    = 128,
    parameter        READ_LAT = 2,
    parameter [63:0] SHAPE    = "AUTO",
    parameter        AW       = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             wr_flush,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign rd_data = any_data;

endmodule
