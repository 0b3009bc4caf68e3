bind ipr_det_window ipr_det_win_chk u_win_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .q_valid (q_valid_reg),
    .q_num   (q_num_reg),
    .q_den   (q_den_reg),
    .saturate(saturate),
    .u_valid (u_valid_reg),
    .u_index (u_index_reg)
);
