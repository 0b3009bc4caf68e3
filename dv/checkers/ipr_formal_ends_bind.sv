bind ipr_admission ipr_formal_ends_chk u_formal_ends_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tm_jump     (tm_jump),
    .arm_fire    (arm_fire),
    .cancel_valid(cancel_valid),
    .end_push    (end_push),
    .end_value   (occ_order_end),
    .end_wr      (end_wr_reg),
    .end_rd      (end_rd_reg),
    .armed_end   (armed_end_reg)
);
