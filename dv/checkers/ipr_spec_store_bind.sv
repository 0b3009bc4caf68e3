bind ipr_spec_store ipr_spec_store_chk #(
    .NSUB  (NSUB),
    .NGROUP(NGROUP)
) u_spec_store_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_en    (rd_en),
    .group_hit(group_hit)
);
