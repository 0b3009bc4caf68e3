bind ipr_spec_store ipr_spec_store_chk #(
    .NSUB  (NSUB),
    .NGROUP(NGROUP)
) u_spec_store_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_en           (rd_en),
    .group_hit       (group_hit),
    .wr_en_reg       (wr_en_reg),
    .wr_half_reg     (wr_half_reg),
    .wr_stream_reg   (wr_stream_reg),
    .cx_wr_en_reg    (cx_wr_en_reg),
    .cx_wr_half_reg  (cx_wr_half_reg),
    .cx_wr_stream_reg(cx_wr_stream_reg)
);
