bind ipr_admission ipr_adm_chk u_adm_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .soft_stop (soft_stop),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc_data (desc_data),
    .desc_last (desc_last),
    .desc_index(desc_index),
    .tok_valid (tok_valid),
    .tok_ready (tok_ready),
    .tok_data  (tok_data),
    .arm_valid (arm_valid),
    .arm_ready (arm_ready),
    .ctx_wr    (ctx_wr),
    .rt_we     (rt_we),
    .pt_we     (pt_we),
    .ev_accept (ev_accept),
    .ev_reject (ev_reject),
    .adm_idle  (adm_idle),
`ifdef IPR_CHK_TOP
    // admission has no queue reset input, so the block's own is taken
    .queue_reset(ipr_top.cfg_qreset)
`else
    .queue_reset(1'b0)
`endif
);

bind ipr_admission ipr_adm_windows_chk u_adm_windows_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .adm_idle         (adm_idle),
    .push             (push),
    .last_windows     (last_windows_reg),
    .windows_final    (windows_final),
    .bound_header_done(bound_header_done),
    .bound_done       (bound_done)
);

bind ipr_adm_bound ipr_adm_sched_chk u_adm_sched_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fft_free    (fft_free_reg),
    .fft_drain   (fft_drain_reg),
    .fft_size    (fft_size_reg),
    .commit      (commit),
    .lcode       (lcode),
    .fdm_log2    (fdm_log2),
    .store_half  (store_half),
    .store_double(store_double),
    .next_half   (next_half_reg),
    .rel_free0   (rel_free_reg[0]),
    .rel_free1   (rel_free_reg[1]),
    .corr_done   (corr_done)
);

bind ipr_admission ipr_adm_order_chk u_adm_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tm_jump     (tm_jump),
    .tm_count    (tm_count),
    .arm_fire    (arm_fire),
    .cancel_valid(cancel_valid),
    .end_push    (end_push),
    .end_wr      (end_wr_reg),
    .end_rd      (end_rd_reg),
    .order_valid (order_valid_reg),
    .order_end   (order_end_reg),
    .armed_valid (armed_valid_reg),
    .armed_end   (armed_end_reg)
);
