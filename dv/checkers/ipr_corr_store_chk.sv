module ipr_corr_store_chk #(
    parameter int DATA_W  = 36,
    parameter int ADDR_W  = 10,
    parameter int DEPTH   = 844,
    parameter int NSTREAM = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           3:0] wr_en,
    input logic [           3:0] wr_half,
    input logic [           2:0] wr_stream,
    input logic [4*ADDR_W-1:0]   wr_addr,
    input logic                  rd_en,
    input logic                  rd_half,
    input logic [           2:0] rd_stream,
    input logic [  ADDR_W-1:0]   rd_addr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one-port banks: a write and a read never meet in one bank
  for (genvar c = 0; c < 4; c++) begin : g_sub
    a_bank_conflict :
    assert property (!(wr_en[c] && rd_en && wr_half[c] == rd_half && wr_stream == rd_stream))
    else $error("spectrum store sub-bank %0d half %0d stream %0d written and read in one cycle",
                c, rd_half, rd_stream);
    a_write_range :
    assert property (wr_en[c] |-> wr_addr[c*ADDR_W+:ADDR_W] < DEPTH);
  end

  a_read_range :
  assert property (rd_en |-> rd_addr < DEPTH);

endmodule
