module ipr_corr_share_chk #(
    parameter int ADDR_W = 10,
    parameter int DEPTH  = 844
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cor_rd_en,
    input logic                cx_rd_en,
    input logic                st_rd_en,
    input logic                st_rd_half,
    input logic [         2:0] st_rd_stream,
    input logic [         3:0] cx_wr_en,
    input logic                cx_wr_half,
    input logic [         2:0] cx_wr_stream,
    input logic [4*ADDR_W-1:0] cx_wr_addr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one read port, used by the correlator or by the canceller
  a_read_share :
  assert property (!(cor_rd_en && cx_rd_en))
  else $error("correlator and canceller read the spectrum store in one clock");

  for (genvar c = 0; c < 4; c++) begin : g_sub
    a_cx_bank_conflict :
    assert property (!(cx_wr_en[c] && st_rd_en && cx_wr_half == st_rd_half
                       && cx_wr_stream == st_rd_stream))
    else
      $error(
          "spectrum store sub-bank %0d half %0d stream %0d read during a canceller write",
          c,
          st_rd_half,
          st_rd_stream
      );

    a_cx_write_range :
    assert property (cx_wr_en[c] |-> cx_wr_addr[c*ADDR_W+:ADDR_W] < DEPTH);
  end

endmodule

bind ipr_corr_path ipr_corr_share_chk u_corr_share_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cor_rd_en   (cor_rd_en),
    .cx_rd_en    (cx_rd_en),
    .st_rd_en    (st_rd_en),
    .st_rd_half  (st_rd_half),
    .st_rd_stream(st_rd_stream),
    .cx_wr_en    (cx_wr_en),
    .cx_wr_half  (cx_wr_half),
    .cx_wr_stream(cx_wr_stream),
    .cx_wr_addr  (cx_wr_addr)
);
