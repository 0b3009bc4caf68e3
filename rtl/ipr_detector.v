`include "ipr_defs.vh"

module ipr_detector #(
    parameter PT_LAT = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        pf_valid,
    output wire                        pf_ready,
    input  wire [      `IPR_TAG_W-1:0] pf_tag,
    input  wire [       `IPR_FO_W-1:0] pf_fo,
    input  wire [`IPR_ROOT_SLOT_W-1:0] pf_root,
    input  wire [  `IPR_PB_ADDR_W-1:0] pf_base,
    input  wire [ `IPR_FFT_LOG2_W-1:0] pf_log2n,
    input  wire [      `IPR_EXP_W-1:0] pf_exp,
    input  wire [ `IPR_PROF_SUM_W-1:0] pf_sum,
    input  wire                        pf_last,
    input  wire                        pf_pass,
    output wire                        pf_done,
    output wire                        pb_rd_en,
    output wire [  `IPR_PB_ADDR_W-1:0] pb_rd_addr,
    input  wire [   4*`IPR_PROF_W-1:0] pb_rd_data,
    output wire [      `IPR_TAG_W-1:0] ctx_rd_tag,
    input  wire [       `IPR_CX_W-1:0] ctx_rd_hdr,
    input  wire [       `IPR_AX_W-1:0] ctx_rd_ax,
    output wire                        pt_rd_en,
    output wire [  `IPR_PT_ADDR_W-1:0] pt_rd_addr,
    input  wire [       `IPR_PT_W-1:0] pt_rd_data,
    output wire                        sel_valid,
    input  wire                        sel_ready,
    output wire [      `IPR_TAG_W-1:0] sel_tag,
    output wire [       `IPR_FO_W-1:0] sel_fo,
    output wire [ `IPR_SEL_SLOT_W-1:0] sel_slot,
    output wire                        sel_hit,
    output wire [`IPR_ROOT_SLOT_W-1:0] sel_root,
    output wire [   `IPR_POS256_W-1:0] sel_pos,
    output wire                        sel_last,
    output wire                        dr_valid,
    output wire [      `IPR_TAG_W-1:0] dr_tag,
    output wire [       `IPR_FO_W-1:0] dr_fo,
    output wire [`IPR_PRE_INDEX_W-1:0] dr_pre,
    output wire                        dr_detect,
    output wire                        dr_cancel,
    output wire [    `IPR_DELAY_W-1:0] dr_delay,
    output wire [    `IPR_POWER_W-1:0] dr_power,
    output wire                        dr_fo_valid,
    output wire [      `IPR_TAG_W-1:0] dr_fo_tag,
    output wire [       `IPR_FO_W-1:0] dr_fo_index,
    output wire [    `IPR_POWER_W-1:0] dr_noise,
    output wire [      `IPR_EXP_W-1:0] dr_exp,
    output wire [    `IPR_POWER_W-1:0] dr_noise1,
    output wire [      `IPR_EXP_W-1:0] dr_exp1,
    output wire                        dr_occ_done,
    output wire [      `IPR_TAG_W-1:0] dr_occ_tag
);

  localparam PW = `IPR_PROF_W;
  localparam PIECE_W = 3 * PW + `IPR_PROF_BIN_W + 5;
  localparam LIST_W = 2 * `IPR_WIN_W + 2 * `IPR_PROF_BIN_W + 2 * `IPR_T256_W + 2 * `IPR_GAP_W + 1;
  localparam CAND_W = 2 * PW + `IPR_PROF_BIN_W + 2;
  localparam EDGE_W = PW + 2;

  wire [2:0] emit_seq;
  wire accept;
  wire [2:0] accept_index;
  wire [2:0] prep_index;
  wire [1:0] prep_set;
  wire [2:0] walk_index;
  wire pass_start;
  wire [2:0] pass_index;
  wire pass_parity;
  wire [2:0] scan_index;
  wire window_start;
  wire [2:0] window_index;
  wire window_parity;
  wire mask_start;
  wire [2:0] mask_index;
  wire mask_parity;
  wire result_start;
  wire [2:0] result_index;
  wire result_parity;
  wire [2:0] output_index;

  // stage sequencing
  wire ctx_valid;
  wire [2:0] fo_seq;
  wire prep_ready;
  wire prep_fo_first;
  wire prep_stop;
  wire [`IPR_NPRE_W-1:0] prep_next;
  wire prep_done;
  wire prep_start;
  wire [`IPR_NPRE_W-1:0] prep_first;
  wire scan_ready;
  wire scan_done;
  wire noise_done;
  wire window_ready;
  wire window_release;
  wire collected;
  wire mask_ready;
  wire mask_done;
  wire result_ready;
  wire [2:0] result_fo_seq;
  wire res_valid;
  wire res_last;

  ipr_det_sequencer u_sequencer (
      .clk           (clk),
      .rst_n         (rst_n),
      .pf_valid      (pf_valid),
      .pf_ready      (pf_ready),
      .accept        (accept),
      .accept_index  (accept_index),
      .ctx_valid     (ctx_valid),
      .fo_seq        (fo_seq),
      .emit_seq      (emit_seq),
      .prep_ready    (prep_ready),
      .prep_fo_first (prep_fo_first),
      .prep_stop     (prep_stop),
      .prep_next     (prep_next),
      .prep_done     (prep_done),
      .prep_start    (prep_start),
      .prep_index    (prep_index),
      .prep_set      (prep_set),
      .prep_first    (prep_first),
      .walk_index    (walk_index),
      .scan_ready    (scan_ready),
      .scan_done     (scan_done),
      .pass_start    (pass_start),
      .pass_index    (pass_index),
      .pass_parity   (pass_parity),
      .scan_index    (scan_index),
      .noise_done    (noise_done),
      .window_ready  (window_ready),
      .window_release(window_release),
      .window_start  (window_start),
      .window_index  (window_index),
      .window_parity (window_parity),
      .collected     (collected),
      .mask_ready    (mask_ready),
      .mask_done     (mask_done),
      .mask_start    (mask_start),
      .mask_index    (mask_index),
      .mask_parity   (mask_parity),
      .result_ready  (result_ready),
      .result_fo_seq (result_fo_seq),
      .result_end    (res_valid && res_last),
      .result_start  (result_start),
      .result_index  (result_index),
      .result_parity (result_parity),
      .output_index  (output_index)
  );

  // profile records, context read and levels
  wire open_first;
  wire open_end;
  wire open_last;
  wire [`IPR_TAG_W-1:0] open_tag;
  wire [`IPR_FO_W-1:0] open_fo;
  wire [`IPR_NPRE_W-1:0] open_npre;
  wire [`IPR_EXP_W-1:0] open_exp;
  wire [`IPR_K_W-1:0] open_k;
  wire open_pass;
  wire mask_skirt;
  wire [`IPR_FO_W-1:0] mask_fo;
  wire [`IPR_ROOT_SLOT_W-1:0] mask_root;
  wire [`IPR_EXP_W-1:0] mask_exp;
  wire [`IPR_ROOT_SLOT_W-1:0] result_root;
  wire [`IPR_GAMMA_LEVEL_W-1:0] result_gamma_level;
  wire [`IPR_NPRE_W-1:0] prep_count;
  wire [`IPR_WIN_W-1:0] prep_windows;
  wire [`IPR_TAG_W-1:0] prep_tag;
  wire [`IPR_ROOT_SLOT_W-1:0] prep_root;
  wire [`IPR_NPRE_W-1:0] prep_npre;
  wire [`IPR_LCODE_W-1:0] prep_lcode;
  wire [`IPR_FFT_LOG2_W-1:0] prep_log2n;
  wire [1:0] pass_set;
  wire [`IPR_PB_ADDR_W-1:0] pass_base;
  wire [`IPR_FFT_LOG2_W-1:0] pass_log2n;
  wire [`IPR_LEVEL_W-1:0] pass_alpha_level;
  wire [`IPR_NOISE_SUM_W-1:0] noise_sum;
  wire [`IPR_NOISE_COUNT_W-1:0] noise_count;
  wire noise_valid;
  wire [`IPR_NOISE_W-1:0] noise_value;
  wire [2:0] noise_fo_seq;
  wire noise_fo_first;
  wire noise_fo_end;
  wire [`IPR_EXP_W-1:0] noise_exp;
  wire [1:0] window_set;
  wire [`IPR_WIN_W-1:0] window_count;
  wire [`IPR_LCODE_W-1:0] window_lcode;
  wire [`IPR_FFT_LOG2_W-1:0] window_log2n;
  wire [`IPR_DEC_W-1:0] window_dec;
  wire [`IPR_FFT_LOG2_W-1:0] window_fft_log2;
  wire [`IPR_WIN_W-1:0] mask_count;
  wire [`IPR_LCODE_W-1:0] mask_lcode;
  wire [`IPR_FFT_LOG2_W-1:0] mask_log2n;
  wire [`IPR_LEVEL_W-1:0] mask_beta_level;
  wire [`IPR_NPRE_W-1:0] result_pre_first;
  wire [`IPR_NPRE_W-1:0] result_pre_count;
  wire [`IPR_DEC_W-1:0] result_dec;
  wire [`IPR_FFT_LOG2_W-1:0] result_fft_log2;
  wire [`IPR_FFT_LOG2_W-1:0] result_log2n;
  wire [2:0] output_fo_seq;
  wire output_fo_end;
  wire [`IPR_EXP_W-1:0] output_exp;

  ipr_det_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .accept            (accept),
      .accept_index      (accept_index),
      .pf_tag            (pf_tag),
      .pf_fo             (pf_fo),
      .pf_root           (pf_root),
      .pf_base           (pf_base),
      .pf_log2n          (pf_log2n),
      .pf_exp            (pf_exp),
      .pf_sum            (pf_sum),
      .pf_last           (pf_last),
      .pf_pass           (pf_pass),
      .ctx_rd_tag        (ctx_rd_tag),
      .ctx_rd_hdr        (ctx_rd_hdr),
      .ctx_rd_ax         (ctx_rd_ax),
      .ctx_valid         (ctx_valid),
      .fo_seq            (fo_seq),
      .open_first        (open_first),
      .open_end          (open_end),
      .open_last         (open_last),
      .open_tag          (open_tag),
      .open_fo           (open_fo),
      .open_npre         (open_npre),
      .open_exp          (open_exp),
      .open_k            (open_k),
      .open_pass         (open_pass),
      .prep_start        (prep_start),
      .prep_index        (prep_index),
      .prep_set          (prep_set),
      .prep_first        (prep_first),
      .prep_stop         (prep_stop),
      .walk_index        (walk_index),
      .walk_pre_count    (prep_count),
      .walk_win_count    (prep_windows),
      .prep_tag          (prep_tag),
      .prep_root         (prep_root),
      .prep_npre         (prep_npre),
      .prep_lcode        (prep_lcode),
      .prep_log2n        (prep_log2n),
      .prep_fo_first     (prep_fo_first),
      .pass_index        (pass_index),
      .pass_set          (pass_set),
      .pass_base         (pass_base),
      .pass_log2n        (pass_log2n),
      .pass_alpha_level  (pass_alpha_level),
      .scan_done         (scan_done),
      .scan_index        (scan_index),
      .noise_sum         (noise_sum),
      .noise_count       (noise_count),
      .noise_valid       (noise_valid),
      .noise_done        (noise_done),
      .noise_value       (noise_value),
      .noise_fo_seq      (noise_fo_seq),
      .noise_fo_first    (noise_fo_first),
      .noise_fo_end      (noise_fo_end),
      .noise_exp         (noise_exp),
      .window_index      (window_index),
      .window_set        (window_set),
      .window_count      (window_count),
      .window_lcode      (window_lcode),
      .window_log2n      (window_log2n),
      .window_dec        (window_dec),
      .window_fft_log2   (window_fft_log2),
      .mask_index        (mask_index),
      .mask_count        (mask_count),
      .mask_lcode        (mask_lcode),
      .mask_log2n        (mask_log2n),
      .mask_beta_level   (mask_beta_level),
      .mask_skirt        (mask_skirt),
      .mask_fo           (mask_fo),
      .mask_root         (mask_root),
      .mask_exp          (mask_exp),
      .result_index      (result_index),
      .result_pre_first  (result_pre_first),
      .result_pre_count  (result_pre_count),
      .result_dec        (result_dec),
      .result_fft_log2   (result_fft_log2),
      .result_log2n      (result_log2n),
      .result_fo_seq     (result_fo_seq),
      .result_root       (result_root),
      .result_gamma_level(result_gamma_level),
      .output_index      (output_index),
      .output_fo_seq     (output_fo_seq),
      .output_fo_end     (output_fo_end),
      .output_exp        (output_exp)
  );

  // preamble walk and window geometry, sets taken in turn
  wire [`IPR_FFT_LOG2_W-1:0] mark_log2n;
  wire win_valid;
  wire [1:0] win_set;
  wire [`IPR_WIN_W-1:0] win_index;
  wire [`IPR_WIN_W-1:0] win_id;
  wire [`IPR_PROF_BIN_W-1:0] win_start;
  wire [`IPR_PROF_BIN_W-1:0] win_end;
  wire [`IPR_T256_W-1:0] win_pos;
  wire [`IPR_T256_W-1:0] win_len;
  wire [`IPR_GAP_W-1:0] win_gap_after;
  wire [`IPR_GAP_W-1:0] win_gap_before;
  wire win_wide;
  ipr_det_prep #(
      .PT_LAT(PT_LAT)
  ) u_prep (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (prep_start),
      .set           (prep_set),
      .tag           (prep_tag),
      .root          (prep_root),
      .pre_first     (prep_first),
      .npre          (prep_npre),
      .lcode         (prep_lcode),
      .log2n         (prep_log2n),
      .ready         (prep_ready),
      .pt_rd_en      (pt_rd_en),
      .pt_rd_addr    (pt_rd_addr),
      .pt_rd_data    (pt_rd_data),
      .stop          (prep_stop),
      .pre_next      (prep_next),
      .pre_count     (prep_count),
      .win_count     (prep_windows),
      .done          (prep_done),
      .cur_log2n     (mark_log2n),
      .win_valid     (win_valid),
      .win_set       (win_set),
      .win_index     (win_index),
      .win_id        (win_id),
      .win_start     (win_start),
      .win_end       (win_end),
      .win_pos       (win_pos),
      .win_len       (win_len),
      .win_gap_after (win_gap_after),
      .win_gap_before(win_gap_before),
      .win_wide      (win_wide)
  );

  // boundaries, owners and window lists of three profiles
  wire lane_valid;
  wire [1:0] lane_set;
  wire [`IPR_FFT_LOG2_W-1:0] lane_log2n;
  wire [8:0] lane_word;
  wire [3:0] lane_boundary;
  wire [3:0] lane_owned;
  wire [4*`IPR_WIN_W-1:0] lane_owner;
  wire list_rd_en;
  wire [1:0] list_rd_set;
  wire [`IPR_WIN_W-1:0] list_rd_index;
  wire [LIST_W-1:0] list_rd_data;
  wire look_en;
  wire [1:0] look_set;
  wire [`IPR_PROF_BIN_W-1:0] look_end;
  wire [`IPR_PROF_BIN_W-1:0] look_start;
  wire [`IPR_WIN_W-1:0] look_target;
  wire look_target_valid;
  wire [`IPR_WIN_W-1:0] look_previous;
  wire [`IPR_T256_W-1:0] look_previous_len;
  wire look_previous_valid;

  ipr_det_marks #(
      .LIST_W(LIST_W)
  ) u_marks (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (prep_start),
      .clear_set          (prep_set),
      .mark_log2n         (mark_log2n),
      .mark_valid         (win_valid),
      .mark_set           (win_set),
      .mark_index         (win_index),
      .mark_id            (win_id),
      .mark_start         (win_start),
      .mark_end           (win_end),
      .mark_pos           (win_pos),
      .mark_len           (win_len),
      .mark_gap_after     (win_gap_after),
      .mark_gap_before    (win_gap_before),
      .mark_wide          (win_wide),
      .lane_valid         (lane_valid),
      .lane_set           (lane_set),
      .lane_log2n         (lane_log2n),
      .lane_word          (lane_word),
      .lane_boundary      (lane_boundary),
      .lane_owned         (lane_owned),
      .lane_owner         (lane_owner),
      .list_rd_en         (list_rd_en),
      .list_rd_set        (list_rd_set),
      .list_rd_index      (list_rd_index),
      .list_rd_data       (list_rd_data),
      .look_en            (look_en),
      .look_set           (look_set),
      .look_end           (look_end),
      .look_start         (look_start),
      .look_target        (look_target),
      .look_target_valid  (look_target_valid),
      .look_previous      (look_previous),
      .look_previous_len  (look_previous_len),
      .look_previous_valid(look_previous_valid)
  );

  // pass over the profile, one word a clock
  wire piece_rd_en;
  wire piece_rd_parity;
  wire [1:0] piece_rd_quarter;
  wire [`IPR_WIN_W-1:0] piece_rd_id;
  wire [PIECE_W-1:0] piece_rd_data;
  wire [8*PIECE_W-1:0] heads;
  wire [7:0] heads_at_boundary;
  wire [7:0] heads_owned;
  wire [8*PW-1:0] first_powers;
  wire [8*PW-1:0] last_powers;
  wire [8*CAND_W-1:0] before_cands;
  wire [8*EDGE_W-1:0] after_edges;
  ipr_det_scan #(
      .PIECE_W(PIECE_W),
      .CAND_W (CAND_W),
      .EDGE_W (EDGE_W)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (pass_start),
      .set              (pass_set),
      .parity           (pass_parity),
      .base             (pass_base),
      .log2n            (pass_log2n),
      .alpha_level      (pass_alpha_level),
      .ready            (scan_ready),
      .pb_rd_en         (pb_rd_en),
      .pb_rd_addr       (pb_rd_addr),
      .pb_rd_data       (pb_rd_data),
      .read_done        (pf_done),
      .done             (scan_done),
      .noise_sum        (noise_sum),
      .noise_count      (noise_count),
      .lane_valid       (lane_valid),
      .lane_set         (lane_set),
      .lane_log2n       (lane_log2n),
      .lane_word        (lane_word),
      .lane_boundary    (lane_boundary),
      .lane_owned       (lane_owned),
      .lane_owner       (lane_owner),
      .piece_rd_en      (piece_rd_en),
      .piece_rd_parity  (piece_rd_parity),
      .piece_rd_quarter (piece_rd_quarter),
      .piece_rd_id      (piece_rd_id),
      .piece_rd_data    (piece_rd_data),
      .heads            (heads),
      .heads_at_boundary(heads_at_boundary),
      .heads_owned      (heads_owned),
      .first_powers     (first_powers),
      .last_powers      (last_powers),
      .before_cands     (before_cands),
      .after_edges      (after_edges)
  );

  // windows, one a clock, profiles back to back
  wire peak_valid;
  wire peak_last;
  wire peak_found;
  wire [PW-1:0] peak_power;
  wire [`IPR_PROF_BIN_W-1:0] peak_bin;
  wire [`IPR_WIN_W-1:0] peak_finder;
  wire [`IPR_WIN_W-1:0] peak_holder;
  wire [`IPR_T256_W-1:0] peak_t256;
  wire [`IPR_POS256_W-1:0] peak_pos;
  ipr_det_window #(
      .PIECE_W(PIECE_W),
      .LIST_W (LIST_W),
      .CAND_W (CAND_W),
      .EDGE_W (EDGE_W)
  ) u_window (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (window_start),
      .set                (window_set),
      .parity             (window_parity),
      .count              (window_count),
      .lcode              (window_lcode),
      .log2n              (window_log2n),
      .dec                (window_dec),
      .fft_log2           (window_fft_log2),
      .ready              (window_ready),
      .release_set        (window_release),
      .list_rd_en         (list_rd_en),
      .list_rd_set        (list_rd_set),
      .list_rd_index      (list_rd_index),
      .list_rd_data       (list_rd_data),
      .look_en            (look_en),
      .look_set           (look_set),
      .look_end           (look_end),
      .look_start         (look_start),
      .look_target        (look_target),
      .look_target_valid  (look_target_valid),
      .look_previous      (look_previous),
      .look_previous_len  (look_previous_len),
      .look_previous_valid(look_previous_valid),
      .piece_rd_en        (piece_rd_en),
      .piece_rd_parity    (piece_rd_parity),
      .piece_rd_quarter   (piece_rd_quarter),
      .piece_rd_id        (piece_rd_id),
      .piece_rd_data      (piece_rd_data),
      .heads              (heads),
      .heads_at_boundary  (heads_at_boundary),
      .heads_owned        (heads_owned),
      .first_powers       (first_powers),
      .last_powers        (last_powers),
      .before_cands       (before_cands),
      .after_edges        (after_edges),
      .peak_valid         (peak_valid),
      .peak_last          (peak_last),
      .peak_found         (peak_found),
      .peak_power         (peak_power),
      .peak_bin           (peak_bin),
      .peak_finder        (peak_finder),
      .peak_holder        (peak_holder),
      .peak_t256          (peak_t256),
      .peak_pos           (peak_pos)
  );

  // leakage mask and the strongest kept peak of each preamble
  wire best_rd_en;
  wire best_rd_parity;
  wire [`IPR_PRE_INDEX_W-1:0] best_rd_index;
  wire best_rd_detect;
  wire [PW-1:0] best_rd_power;
  wire [`IPR_T256_W-1:0] best_rd_t256;
  wire best_rd_main;
  wire [`IPR_PROF_BIN_W-1:0] best_rd_bin;
  wire [`IPR_POS256_W-1:0] best_rd_pos;
  wire [`IPR_K_MAX-1:0] canc_hit;
  wire [`IPR_K_MAX*`IPR_ROOT_SLOT_W-1:0] canc_root;
  wire [`IPR_K_MAX*`IPR_PROF_BIN_W-1:0] canc_bin;
  wire [`IPR_K_MAX*`IPR_PROF_W-1:0] canc_power;
  wire [`IPR_K_MAX*`IPR_EXP_W-1:0] canc_exp;
  ipr_det_peak u_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .peak_valid    (peak_valid),
      .peak_last     (peak_last),
      .peak_found    (peak_found),
      .peak_power    (peak_power),
      .peak_bin      (peak_bin),
      .peak_finder   (peak_finder),
      .peak_holder   (peak_holder),
      .peak_t256     (peak_t256),
      .peak_pos      (peak_pos),
      .collected     (collected),
      .start         (mask_start),
      .parity        (mask_parity),
      .count         (mask_count),
      .lcode         (mask_lcode),
      .log2n         (mask_log2n),
      .beta_level    (mask_beta_level),
      .skirt         (mask_skirt),
      .root          (mask_root),
      .exp           (mask_exp),
      .canc_hit      (canc_hit),
      .canc_root     (canc_root),
      .canc_bin      (canc_bin),
      .canc_power    (canc_power),
      .canc_exp      (canc_exp),
      .ready         (mask_ready),
      .done          (mask_done),
      .best_rd_en    (best_rd_en),
      .best_rd_parity(best_rd_parity),
      .best_rd_index (best_rd_index),
      .best_rd_detect(best_rd_detect),
      .best_rd_power (best_rd_power),
      .best_rd_t256  (best_rd_t256),
      .best_rd_main  (best_rd_main),
      .best_rd_bin   (best_rd_bin),
      .best_rd_pos   (best_rd_pos)
  );

  // decisions and delays, into the result store of the frequency occasion
  wire res_write;
  wire [`IPR_PRE_INDEX_W-1:0] res_index;
  wire res_detect;
  wire [`IPR_DELAY_W-1:0] res_delay;
  wire [`IPR_POWER_W-1:0] res_power;
  wire res_cand;
  wire [`IPR_ROOT_SLOT_W-1:0] res_root;
  wire [`IPR_PROF_BIN_W-1:0] res_bin;
  wire [`IPR_POS256_W-1:0] res_pos;
  ipr_det_result u_result (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (result_start),
      .parity        (result_parity),
      .pre_first     (result_pre_first),
      .pre_count     (result_pre_count),
      .dec           (result_dec),
      .fft_log2      (result_fft_log2),
      .log2n         (result_log2n),
      .root          (result_root),
      .gamma_level   (result_gamma_level),
      .ready         (result_ready),
      .best_rd_en    (best_rd_en),
      .best_rd_parity(best_rd_parity),
      .best_rd_index (best_rd_index),
      .best_rd_detect(best_rd_detect),
      .best_rd_power (best_rd_power),
      .best_rd_t256  (best_rd_t256),
      .best_rd_main  (best_rd_main),
      .best_rd_bin   (best_rd_bin),
      .best_rd_pos   (best_rd_pos),
      .res_valid     (res_valid),
      .res_last      (res_last),
      .res_write     (res_write),
      .res_index     (res_index),
      .res_detect    (res_detect),
      .res_delay     (res_delay),
      .res_power     (res_power),
      .res_cand      (res_cand),
      .res_root      (res_root),
      .res_bin       (res_bin),
      .res_pos       (res_pos)
  );

  // frequency occasion lines, held back for the merge when the occasion is searched twice
  wire e_valid;
  wire [`IPR_TAG_W-1:0] e_tag;
  wire [`IPR_FO_W-1:0] e_fo;
  wire [`IPR_PRE_INDEX_W-1:0] e_pre;
  wire e_detect;
  wire [`IPR_DELAY_W-1:0] e_delay;
  wire [`IPR_POWER_W-1:0] e_power;
  wire [`IPR_K_W-1:0] e_k;
  wire e_pass;
  wire e_cand;
  wire [`IPR_ROOT_SLOT_W-1:0] e_root;
  wire [`IPR_PROF_BIN_W-1:0] e_bin;
  wire [`IPR_POS256_W-1:0] e_pos;
  wire [PW-1:0] e_raw_power;
  wire [`IPR_EXP_W-1:0] e_raw_exp;
  wire e_fo_valid;
  wire [`IPR_TAG_W-1:0] e_fo_tag;
  wire [`IPR_FO_W-1:0] e_fo_index;
  wire [`IPR_POWER_W-1:0] e_noise;
  wire [`IPR_EXP_W-1:0] e_exp;
  wire [`IPR_K_W-1:0] e_fo_k;
  wire e_fo_pass;
  wire e_occ_done;
  wire [`IPR_TAG_W-1:0] e_occ_tag;

  ipr_det_emit u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_valid  (ctx_valid),
      .open_seq    (fo_seq),
      .open_first  (open_first),
      .open_end    (open_end),
      .open_last   (open_last),
      .open_tag    (open_tag),
      .open_fo     (open_fo),
      .open_npre   (open_npre),
      .open_exp    (open_exp),
      .open_k      (open_k),
      .open_pass   (open_pass),
      .noise_valid (noise_valid),
      .noise_seq   (noise_fo_seq),
      .noise_first (noise_fo_first),
      .noise_end   (noise_fo_end),
      .noise_value (noise_value),
      .noise_exp   (noise_exp),
      .res_valid   (res_valid),
      .res_last    (res_last),
      .res_write   (res_write),
      .res_seq     (output_fo_seq),
      .res_end     (output_fo_end),
      .res_index   (res_index),
      .res_detect  (res_detect),
      .res_delay   (res_delay),
      .res_power   (res_power),
      .res_exp     (output_exp),
      .res_cand    (res_cand),
      .res_root    (res_root),
      .res_bin     (res_bin),
      .res_pos     (res_pos),
      .emit_seq    (emit_seq),
      .dr_valid    (e_valid),
      .dr_tag      (e_tag),
      .dr_fo       (e_fo),
      .dr_pre      (e_pre),
      .dr_detect   (e_detect),
      .dr_delay    (e_delay),
      .dr_power    (e_power),
      .dr_k        (e_k),
      .dr_pass     (e_pass),
      .dr_cand     (e_cand),
      .dr_root     (e_root),
      .dr_bin      (e_bin),
      .dr_pos      (e_pos),
      .dr_raw_power(e_raw_power),
      .dr_raw_exp  (e_raw_exp),
      .dr_fo_valid (e_fo_valid),
      .dr_fo_tag   (e_fo_tag),
      .dr_fo_index (e_fo_index),
      .dr_noise    (e_noise),
      .dr_exp      (e_exp),
      .dr_fo_k     (e_fo_k),
      .dr_fo_pass  (e_fo_pass),
      .dr_occ_done (e_occ_done),
      .dr_occ_tag  (e_occ_tag)
  );

  // selection, cancelled peaks and merge
  ipr_det_sic u_sic (
      .clk        (clk),
      .rst_n      (rst_n),
      .e_valid    (e_valid),
      .e_tag      (e_tag),
      .e_fo       (e_fo),
      .e_pre      (e_pre),
      .e_detect   (e_detect),
      .e_delay    (e_delay),
      .e_power    (e_power),
      .e_k        (e_k),
      .e_pass     (e_pass),
      .e_cand     (e_cand),
      .e_root     (e_root),
      .e_bin      (e_bin),
      .e_pos      (e_pos),
      .e_raw_power(e_raw_power),
      .e_raw_exp  (e_raw_exp),
      .e_fo_valid (e_fo_valid),
      .e_fo_tag   (e_fo_tag),
      .e_fo_index (e_fo_index),
      .e_noise    (e_noise),
      .e_exp      (e_exp),
      .e_fo_k     (e_fo_k),
      .e_fo_pass  (e_fo_pass),
      .e_occ_done (e_occ_done),
      .e_occ_tag  (e_occ_tag),
      .canc_fo    (mask_fo),
      .canc_hit   (canc_hit),
      .canc_root  (canc_root),
      .canc_bin   (canc_bin),
      .canc_power (canc_power),
      .canc_exp   (canc_exp),
      .sel_valid  (sel_valid),
      .sel_ready  (sel_ready),
      .sel_tag    (sel_tag),
      .sel_fo     (sel_fo),
      .sel_slot   (sel_slot),
      .sel_hit    (sel_hit),
      .sel_root   (sel_root),
      .sel_pos    (sel_pos),
      .sel_last   (sel_last),
      .dr_valid   (dr_valid),
      .dr_tag     (dr_tag),
      .dr_fo      (dr_fo),
      .dr_pre     (dr_pre),
      .dr_detect  (dr_detect),
      .dr_cancel  (dr_cancel),
      .dr_delay   (dr_delay),
      .dr_power   (dr_power),
      .dr_fo_valid(dr_fo_valid),
      .dr_fo_tag  (dr_fo_tag),
      .dr_fo_index(dr_fo_index),
      .dr_noise   (dr_noise),
      .dr_exp     (dr_exp),
      .dr_noise1  (dr_noise1),
      .dr_exp1    (dr_exp1),
      .dr_occ_done(dr_occ_done),
      .dr_occ_tag (dr_occ_tag)
  );

endmodule
