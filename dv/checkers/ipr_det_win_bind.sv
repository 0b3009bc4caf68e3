bind ipr_det_window ipr_det_win_chk u_win_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .q_valid   (q_valid_reg),
    .q_num     (q_num_reg),
    .q_den     (q_den_reg),
    .saturate  (saturate),
    .u_valid   (u_valid_reg),
    .u_index   (u_index_reg),
    .take      (take),
    .in_flight (in_flight_reg != 6'd0),
    .same_mode (lcode == lcode_reg && log2n == log2n_reg && dec == dec_reg &&
                fft_log2 == fft_log2_reg),
    .back      (e_valid_reg && e_found_reg && e_back),
    .back_bin  (e_bin_reg),
    .back_start(e_ctx_reg[CTX_W-9-:11]),
    .back_delay(e_returned)
);
