bind ipr_det_marks ipr_det_bank_chk #(
    .BANKS(3)
) u_list_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .write({g_list[2].list_write, g_list[1].list_write, g_list[0].list_write}),
    .read ({g_list[2].list_read, g_list[1].list_read, g_list[0].list_read})
);

bind ipr_det_scan ipr_det_bank_chk #(
    .BANKS(8)
) u_piece_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .write({
      g_lane[3].g_parity[1].piece_write,
      g_lane[3].g_parity[0].piece_write,
      g_lane[2].g_parity[1].piece_write,
      g_lane[2].g_parity[0].piece_write,
      g_lane[1].g_parity[1].piece_write,
      g_lane[1].g_parity[0].piece_write,
      g_lane[0].g_parity[1].piece_write,
      g_lane[0].g_parity[0].piece_write
    }),
    .read ({
      g_lane[3].g_parity[1].piece_read,
      g_lane[3].g_parity[0].piece_read,
      g_lane[2].g_parity[1].piece_read,
      g_lane[2].g_parity[0].piece_read,
      g_lane[1].g_parity[1].piece_read,
      g_lane[1].g_parity[0].piece_read,
      g_lane[0].g_parity[1].piece_read,
      g_lane[0].g_parity[0].piece_read
    })
);

bind ipr_det_peak ipr_det_bank_chk #(
    .BANKS(3)
) u_token_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .write({g_tokens[2].token_write, g_tokens[1].token_write, g_tokens[0].token_write}),
    .read ({g_tokens[2].token_read, g_tokens[1].token_read, g_tokens[0].token_read})
);

bind ipr_det_marks ipr_det_bank_chk #(
    .BANKS(12)
) u_map_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .write({
      g_map[3].g_set[2].map_write,
      g_map[3].g_set[1].map_write,
      g_map[3].g_set[0].map_write,
      g_map[2].g_set[2].map_write,
      g_map[2].g_set[1].map_write,
      g_map[2].g_set[0].map_write,
      g_map[1].g_set[2].map_write,
      g_map[1].g_set[1].map_write,
      g_map[1].g_set[0].map_write,
      g_map[0].g_set[2].map_write,
      g_map[0].g_set[1].map_write,
      g_map[0].g_set[0].map_write
    }),
    .read ({
      g_map[3].g_set[2].map_read,
      g_map[3].g_set[1].map_read,
      g_map[3].g_set[0].map_read,
      g_map[2].g_set[2].map_read,
      g_map[2].g_set[1].map_read,
      g_map[2].g_set[0].map_read,
      g_map[1].g_set[2].map_read,
      g_map[1].g_set[1].map_read,
      g_map[1].g_set[0].map_read,
      g_map[0].g_set[2].map_read,
      g_map[0].g_set[1].map_read,
      g_map[0].g_set[0].map_read
    })
);

bind ipr_det_marks ipr_det_bank_chk #(
    .BANKS(3)
) u_back_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .write({g_back[2].back_write, g_back[1].back_write, g_back[0].back_write}),
    .read ({g_back[2].back_read, g_back[1].back_read, g_back[0].back_read})
);
