bind ipr_corr_path ipr_corr_store_chk u_corr_store_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (st_wr_en),
    .wr_half  (st_wr_half),
    .wr_stream(st_wr_stream),
    .wr_addr  (st_wr_addr),
    .rd_en    (st_rd_en),
    .rd_half  (st_rd_half),
    .rd_stream(st_rd_stream),
    .rd_addr  (st_rd_addr)
);
