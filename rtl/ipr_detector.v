`include "ipr_defs.vh"

module ipr_detector (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     pf_valid,
    output wire                     pf_ready,
    input  wire [   `IPR_TAG_W-1:0] pf_tag,
    input  wire [              2:0] pf_fo,
    input  wire [              5:0] pf_root,
    input  wire [             11:0] pf_base,
    input  wire [              3:0] pf_log2n,
    input  wire [   `IPR_EXP_W-1:0] pf_exp,
    input  wire [             47:0] pf_sum,
    input  wire                     pf_last,
    output wire                     pf_done,
    output wire                     pb_rd_en,
    output wire [             11:0] pb_rd_addr,
    input  wire [4*`IPR_PROF_W-1:0] pb_rd_data,
    output wire [   `IPR_TAG_W-1:0] ctx_rd_tag,
    input  wire [    `IPR_CX_W-1:0] ctx_rd_hdr,
    input  wire [    `IPR_AX_W-1:0] ctx_rd_ax,
    output wire                     pt_rd_en,
    output wire [              9:0] pt_rd_addr,
    input  wire [    `IPR_PT_W-1:0] pt_rd_data,
    output wire                     dr_valid,
    output wire [   `IPR_TAG_W-1:0] dr_tag,
    output wire [              2:0] dr_fo,
    output wire [              5:0] dr_pre,
    output wire                     dr_detect,
    output wire [ `IPR_DELAY_W-1:0] dr_delay,
    output wire [ `IPR_POWER_W-1:0] dr_power,
    output wire                     dr_fo_valid,
    output wire [   `IPR_TAG_W-1:0] dr_fo_tag,
    output wire [              2:0] dr_fo_index,
    output wire [ `IPR_POWER_W-1:0] dr_noise,
    output wire [   `IPR_EXP_W-1:0] dr_exp,
    output wire                     dr_occ_done,
    output wire [   `IPR_TAG_W-1:0] dr_occ_tag
);

  localparam TW = `IPR_TAG_W;
  localparam EW = `IPR_EXP_W;
  localparam PW = `IPR_PROF_W;
  localparam PIECE_W = 3 * PW + 12;
  localparam LIST_W = 8 + 8 + 11 + 11 + 21 + 21 + 1;
  localparam NREC = 8;
  // profiles are numbered modulo 16 and their records are kept by the low three bits
  localparam SEQ_W = 4;

  // profile records, written at acceptance and filled in along the stages
  reg [TW-1:0] rec_tag[0:NREC-1];
  reg [2:0] rec_fo[0:NREC-1];
  reg [5:0] rec_root[0:NREC-1];
  reg [11:0] rec_base[0:NREC-1];
  reg [3:0] rec_log2n[0:NREC-1];
  reg [EW-1:0] rec_exp[0:NREC-1];
  reg [47:0] rec_sum[0:NREC-1];
  reg rec_last[0:NREC-1];
  reg [1:0] rec_lcode[0:NREC-1];
  reg [1:0] rec_dec[0:NREC-1];
  reg [3:0] rec_fft_log2[0:NREC-1];
  reg [6:0] rec_npre[0:NREC-1];
  reg [15:0] rec_beta[0:NREC-1];
  reg [2:0] rec_fo_seq[0:NREC-1];
  reg rec_fo_first[0:NREC-1];
  reg rec_fo_end[0:NREC-1];
  reg [1:0] rec_set[0:NREC-1];
  reg [6:0] rec_pre_first[0:NREC-1];
  reg [6:0] rec_pre_count[0:NREC-1];
  reg [7:0] rec_win_count[0:NREC-1];
  reg [31:0] rec_mean[0:NREC-1];
  reg [39:0] rec_alpha_level[0:NREC-1];
  reg [39:0] rec_beta_level[0:NREC-1];

  // stage counters
  reg [SEQ_W-1:0] accept_seq_reg;
  reg [SEQ_W-1:0] prep_seq_reg;
  reg [SEQ_W-1:0] prepped_seq_reg;
  reg [SEQ_W-1:0] pass_seq_reg;
  reg [SEQ_W-1:0] scanned_seq_reg;
  reg [SEQ_W-1:0] noise_seq_reg;
  reg [SEQ_W-1:0] window_seq_reg;
  reg [SEQ_W-1:0] released_seq_reg;
  reg [SEQ_W-1:0] collected_seq_reg;
  reg [SEQ_W-1:0] mask_seq_reg;
  reg [SEQ_W-1:0] masked_seq_reg;
  reg [SEQ_W-1:0] result_seq_reg;
  reg [SEQ_W-1:0] resulted_seq_reg;
  reg ctx_valid_reg;
  reg [2:0] ctx_index_reg;
  reg fo_open_reg;
  reg [2:0] fo_seq_reg;
  reg [6:0] pre_ptr_reg;
  reg [1:0] set_next_reg;
  reg [TW-1:0] ctx_tag_reg;

  wire [2:0] emit_seq;
  wire [2:0] accept_index = accept_seq_reg[2:0];
  wire [2:0] prep_index = prep_seq_reg[2:0];
  wire [2:0] walk_index = prep_index - 3'd1;
  wire [2:0] pass_index = pass_seq_reg[2:0];
  wire [2:0] scan_index = scanned_seq_reg[2:0];
  wire [2:0] window_index = window_seq_reg[2:0];
  wire [2:0] mask_index = mask_seq_reg[2:0];
  wire [2:0] result_index = result_seq_reg[2:0];
  wire [2:0] output_index = resulted_seq_reg[2:0];
  wire [SEQ_W-1:0] in_flight = accept_seq_reg - resulted_seq_reg;
  wire [2:0] fo_in_flight = fo_seq_reg - emit_seq;

  wire accept = pf_valid && pf_ready;

  // acceptance and context read
  wire [6:0] ctx_nroot = ctx_rd_hdr[`IPR_CX_NROOT];
  wire ctx_end = rec_last[ctx_index_reg] || ({1'b0, rec_root[ctx_index_reg]} >= ctx_nroot - 7'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_seq_reg <= {SEQ_W{1'b0}};
      ctx_valid_reg  <= 1'b0;
      fo_open_reg    <= 1'b0;
      fo_seq_reg     <= 3'd0;
    end else begin
      ctx_valid_reg <= accept;
      if (accept) begin
        accept_seq_reg <= accept_seq_reg + 1'b1;
      end
      if (ctx_valid_reg) begin
        fo_open_reg <= !ctx_end;
        if (ctx_end) begin
          fo_seq_reg <= fo_seq_reg + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      ctx_index_reg           <= accept_index;
      ctx_tag_reg             <= pf_tag;
      rec_tag[accept_index]   <= pf_tag;
      rec_fo[accept_index]    <= pf_fo;
      rec_root[accept_index]  <= pf_root;
      rec_base[accept_index]  <= pf_base;
      rec_log2n[accept_index] <= pf_log2n;
      rec_exp[accept_index]   <= pf_exp;
      rec_sum[accept_index]   <= pf_sum;
      rec_last[accept_index]  <= pf_last;
    end
    if (ctx_valid_reg) begin
      rec_lcode[ctx_index_reg]    <= ctx_rd_hdr[`IPR_CX_LCODE];
      rec_dec[ctx_index_reg]      <= ctx_rd_hdr[`IPR_CX_DEC];
      rec_fft_log2[ctx_index_reg] <= ctx_rd_hdr[`IPR_CX_FFT_LOG2];
      rec_npre[ctx_index_reg]     <= ctx_rd_hdr[`IPR_CX_NPRE];
      rec_beta[ctx_index_reg]     <= ctx_rd_ax[`IPR_AX_BETA];
      rec_fo_seq[ctx_index_reg]   <= fo_seq_reg;
      rec_fo_first[ctx_index_reg] <= !fo_open_reg;
      rec_fo_end[ctx_index_reg]   <= ctx_end;
    end
  end

  // alpha level from the mean bin, two 16 by 16 products and one add
  wire [3:0] ctx_log2n = rec_log2n[ctx_index_reg];
  wire [47:0] mean_full = rec_sum[ctx_index_reg] >> ctx_log2n;
  reg [2:0] alpha_step_reg;
  reg [2:0] alpha_index_reg[0:2];
  reg [15:0] alpha_reg;
  reg [31:0] mean_reg;
  reg [31:0] alpha_low_reg;
  reg [31:0] alpha_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alpha_step_reg <= 3'd0;
    end else begin
      alpha_step_reg <= {alpha_step_reg[1:0], ctx_valid_reg};
    end
  end

  always @(posedge clk) begin
    alpha_index_reg[0] <= ctx_index_reg;
    alpha_index_reg[1] <= alpha_index_reg[0];
    alpha_index_reg[2] <= alpha_index_reg[1];
    alpha_reg          <= ctx_rd_ax[`IPR_AX_ALPHA];
    mean_reg           <= (mean_full[47:32] != 16'd0) ? 32'hffffffff : mean_full[31:0];
    alpha_low_reg      <= alpha_reg * mean_reg[15:0];
    alpha_high_reg     <= alpha_reg * mean_reg[31:16];
    if (alpha_step_reg[0]) begin
      rec_mean[alpha_index_reg[0]] <= mean_reg;
    end
    if (alpha_step_reg[2]) begin
      rec_alpha_level[alpha_index_reg[2]] <= {alpha_high_reg, 8'd0} + {16'd0, alpha_low_reg[31:8]};
    end
  end

  // preamble walk and window geometry, sets taken in turn
  wire prep_ready;
  wire prep_stop;
  wire [6:0] prep_next;
  wire [6:0] prep_count;
  wire [7:0] prep_windows;
  wire prep_done;
  wire [3:0] prep_log2n;
  wire win_valid;
  wire [1:0] win_set;
  wire [7:0] win_index;
  wire [7:0] win_id;
  wire [10:0] win_start;
  wire [10:0] win_end;
  wire [20:0] win_pos;
  wire [20:0] win_len;
  wire win_wide;
  wire [SEQ_W-1:0] sets_held = prep_seq_reg - released_seq_reg;
  wire prep_start = (prep_seq_reg != accept_seq_reg) && !ctx_valid_reg && prep_ready &&
      (sets_held <= 4'd2);
  wire [6:0] prep_first = rec_fo_first[prep_index] ? 7'd0 : prep_stop ? prep_next : pre_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_seq_reg    <= {SEQ_W{1'b0}};
      prepped_seq_reg <= {SEQ_W{1'b0}};
      pre_ptr_reg     <= 7'd0;
      set_next_reg    <= 2'd0;
    end else begin
      if (prep_start) begin
        prep_seq_reg <= prep_seq_reg + 1'b1;
        set_next_reg <= (set_next_reg == 2'd2) ? 2'd0 : set_next_reg + 2'd1;
      end
      if (prep_stop) begin
        pre_ptr_reg <= prep_next;
      end
      if (prep_done) begin
        prepped_seq_reg <= prepped_seq_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (prep_start) begin
      rec_set[prep_index]       <= set_next_reg;
      rec_pre_first[prep_index] <= prep_first;
    end
    if (prep_stop) begin
      rec_pre_count[walk_index] <= prep_count;
      rec_win_count[walk_index] <= prep_windows;
    end
  end

  ipr_det_prep u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (prep_start),
      .set       (set_next_reg),
      .tag       (rec_tag[prep_index]),
      .root      (rec_root[prep_index]),
      .pre_first (prep_first),
      .npre      (rec_npre[prep_index]),
      .lcode     (rec_lcode[prep_index]),
      .log2n     (rec_log2n[prep_index]),
      .ready     (prep_ready),
      .pt_rd_en  (pt_rd_en),
      .pt_rd_addr(pt_rd_addr),
      .pt_rd_data(pt_rd_data),
      .stop      (prep_stop),
      .pre_next  (prep_next),
      .pre_count (prep_count),
      .win_count (prep_windows),
      .done      (prep_done),
      .cur_log2n (prep_log2n),
      .win_valid (win_valid),
      .win_set   (win_set),
      .win_index (win_index),
      .win_id    (win_id),
      .win_start (win_start),
      .win_end   (win_end),
      .win_pos   (win_pos),
      .win_len   (win_len),
      .win_wide  (win_wide)
  );

  // boundaries, owners and window lists of three profiles
  wire lane_valid;
  wire [1:0] lane_set;
  wire [3:0] lane_log2n;
  wire [8:0] lane_word;
  wire [3:0] lane_boundary;
  wire [3:0] lane_owned;
  wire [31:0] lane_owner;
  wire list_rd_en;
  wire [1:0] list_rd_set;
  wire [7:0] list_rd_index;
  wire [LIST_W-1:0] list_rd_data;
  wire look_en;
  wire [1:0] look_set;
  wire [10:0] look_end;
  wire [7:0] look_target;
  wire look_target_valid;

  ipr_det_marks #(
      .LIST_W(LIST_W)
  ) u_marks (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (prep_start),
      .clear_set        (set_next_reg),
      .mark_log2n       (prep_log2n),
      .mark_valid       (win_valid),
      .mark_set         (win_set),
      .mark_index       (win_index),
      .mark_id          (win_id),
      .mark_start       (win_start),
      .mark_end         (win_end),
      .mark_pos         (win_pos),
      .mark_len         (win_len),
      .mark_wide        (win_wide),
      .lane_valid       (lane_valid),
      .lane_set         (lane_set),
      .lane_log2n       (lane_log2n),
      .lane_word        (lane_word),
      .lane_boundary    (lane_boundary),
      .lane_owned       (lane_owned),
      .lane_owner       (lane_owner),
      .list_rd_en       (list_rd_en),
      .list_rd_set      (list_rd_set),
      .list_rd_index    (list_rd_index),
      .list_rd_data     (list_rd_data),
      .look_en          (look_en),
      .look_set         (look_set),
      .look_end         (look_end),
      .look_target      (look_target),
      .look_target_valid(look_target_valid)
  );

  // pass over the profile, one word a clock
  wire scan_ready;
  wire scan_done;
  wire [42:0] noise_sum;
  wire [11:0] noise_count;
  wire piece_rd_en;
  wire piece_rd_parity;
  wire [1:0] piece_rd_quarter;
  wire [7:0] piece_rd_id;
  wire [PIECE_W-1:0] piece_rd_data;
  wire [8*PIECE_W-1:0] heads;
  wire [7:0] heads_at_boundary;
  wire [8*PW-1:0] first_powers;
  wire [8*PW-1:0] last_powers;
  wire [SEQ_W-1:0] passes_unreleased = pass_seq_reg - released_seq_reg;
  wire pass_start = (pass_seq_reg != prepped_seq_reg) && scan_ready && (passes_unreleased <= 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_seq_reg    <= {SEQ_W{1'b0}};
      scanned_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (pass_start) begin
        pass_seq_reg <= pass_seq_reg + 1'b1;
      end
      if (scan_done) begin
        scanned_seq_reg <= scanned_seq_reg + 1'b1;
      end
    end
  end

  ipr_det_scan #(
      .PIECE_W(PIECE_W)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (pass_start),
      .set              (rec_set[pass_index]),
      .parity           (pass_seq_reg[0]),
      .base             (rec_base[pass_index]),
      .log2n            (rec_log2n[pass_index]),
      .alpha_level      (rec_alpha_level[pass_index]),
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
      .first_powers     (first_powers),
      .last_powers      (last_powers)
  );

  // Profile noise floor by the iterative divider, then the beta level. The
  // divider runs even when no bin is below the alpha level and its quotient is
  // then replaced by the mean, so the level is ready at the same cycle.
  reg [2:0] noise_index_reg;
  reg [3:0] level_step_reg;
  reg [31:0] noise_reg;
  reg [31:0] beta_low_reg;
  reg [31:0] beta_high_reg;
  wire div_busy;
  wire div_done;
  wire [31:0] div_quotient;
  reg noise_empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_step_reg <= 4'd0;
      noise_seq_reg  <= {SEQ_W{1'b0}};
    end else begin
      level_step_reg <= {level_step_reg[2:0], div_done};
      if (level_step_reg[3]) begin
        noise_seq_reg <= noise_seq_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (scan_done) begin
      noise_index_reg <= scan_index;
      noise_empty_reg <= (noise_count == 12'd0);
    end
    if (div_done) begin
      noise_reg <= noise_empty_reg ? rec_mean[noise_index_reg] : div_quotient;
    end
    beta_low_reg  <= rec_beta[noise_index_reg] * noise_reg[15:0];
    beta_high_reg <= rec_beta[noise_index_reg] * noise_reg[31:16];
    if (level_step_reg[2]) begin
      rec_beta_level[noise_index_reg] <= {beta_high_reg, 8'd0} + {16'd0, beta_low_reg[31:8]};
    end
  end

  ipr_div_iter #(
      .NUM_W(43),
      .DEN_W(12),
      .QUO_W(32)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (scan_done),
      .numerator  (noise_sum),
      .denominator(noise_count),
      .busy       (div_busy),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  // windows, one a clock, profiles back to back
  wire window_ready;
  wire window_release;
  wire peak_valid;
  wire peak_last;
  wire peak_parity;
  wire peak_found;
  wire [PW-1:0] peak_power;
  wire [10:0] peak_bin;
  wire [7:0] peak_finder;
  wire [7:0] peak_holder;
  wire [20:0] peak_t256;
  wire [SEQ_W-1:0] windows_unmasked = window_seq_reg - masked_seq_reg;
  wire window_start = (window_seq_reg != scanned_seq_reg) && window_ready &&
      (windows_unmasked <= 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      window_seq_reg   <= {SEQ_W{1'b0}};
      released_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (window_start) begin
        window_seq_reg <= window_seq_reg + 1'b1;
      end
      if (window_release) begin
        released_seq_reg <= released_seq_reg + 1'b1;
      end
    end
  end

  ipr_det_window #(
      .PIECE_W(PIECE_W),
      .LIST_W (LIST_W)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (window_start),
      .set              (rec_set[window_index]),
      .parity           (window_seq_reg[0]),
      .count            (rec_win_count[window_index]),
      .lcode            (rec_lcode[window_index]),
      .log2n            (rec_log2n[window_index]),
      .ready            (window_ready),
      .release_set      (window_release),
      .list_rd_en       (list_rd_en),
      .list_rd_set      (list_rd_set),
      .list_rd_index    (list_rd_index),
      .list_rd_data     (list_rd_data),
      .look_en          (look_en),
      .look_set         (look_set),
      .look_end         (look_end),
      .look_target      (look_target),
      .look_target_valid(look_target_valid),
      .piece_rd_en      (piece_rd_en),
      .piece_rd_parity  (piece_rd_parity),
      .piece_rd_quarter (piece_rd_quarter),
      .piece_rd_id      (piece_rd_id),
      .piece_rd_data    (piece_rd_data),
      .heads            (heads),
      .heads_at_boundary(heads_at_boundary),
      .first_powers     (first_powers),
      .last_powers      (last_powers),
      .peak_valid       (peak_valid),
      .peak_last        (peak_last),
      .peak_parity      (peak_parity),
      .peak_found       (peak_found),
      .peak_power       (peak_power),
      .peak_bin         (peak_bin),
      .peak_finder      (peak_finder),
      .peak_holder      (peak_holder),
      .peak_t256        (peak_t256)
  );

  // leakage mask and the strongest kept peak of each preamble
  wire collected;
  wire mask_ready;
  wire mask_done;
  wire best_rd_en;
  wire best_rd_parity;
  wire [5:0] best_rd_index;
  wire best_rd_detect;
  wire [PW-1:0] best_rd_power;
  wire [20:0] best_rd_t256;
  wire [SEQ_W-1:0] masks_unreported = mask_seq_reg - resulted_seq_reg;
  wire mask_start = (mask_seq_reg != collected_seq_reg) && (mask_seq_reg != noise_seq_reg) &&
      mask_ready && (masks_unreported <= 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      collected_seq_reg <= {SEQ_W{1'b0}};
      mask_seq_reg      <= {SEQ_W{1'b0}};
      masked_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      if (collected) begin
        collected_seq_reg <= collected_seq_reg + 1'b1;
      end
      if (mask_start) begin
        mask_seq_reg <= mask_seq_reg + 1'b1;
      end
      if (mask_done) begin
        masked_seq_reg <= masked_seq_reg + 1'b1;
      end
    end
  end

  ipr_det_peak u_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .peak_valid    (peak_valid),
      .peak_last     (peak_last),
      .peak_parity   (peak_parity),
      .peak_found    (peak_found),
      .peak_power    (peak_power),
      .peak_bin      (peak_bin),
      .peak_finder   (peak_finder),
      .peak_holder   (peak_holder),
      .peak_t256     (peak_t256),
      .collected     (collected),
      .start         (mask_start),
      .parity        (mask_seq_reg[0]),
      .count         (rec_win_count[mask_index]),
      .lcode         (rec_lcode[mask_index]),
      .log2n         (rec_log2n[mask_index]),
      .beta_level    (rec_beta_level[mask_index]),
      .ready         (mask_ready),
      .done          (mask_done),
      .best_rd_en    (best_rd_en),
      .best_rd_parity(best_rd_parity),
      .best_rd_index (best_rd_index),
      .best_rd_detect(best_rd_detect),
      .best_rd_power (best_rd_power),
      .best_rd_t256  (best_rd_t256)
  );

  // decisions and delays, into the result store of the frequency occasion
  wire result_ready;
  wire res_valid;
  wire res_last;
  wire res_write;
  wire [5:0] res_index;
  wire res_detect;
  wire [`IPR_DELAY_W-1:0] res_delay;
  wire [`IPR_POWER_W-1:0] res_power;
  wire [2:0] result_fo_distance = rec_fo_seq[result_index] - emit_seq;
  wire result_start = (result_seq_reg != masked_seq_reg) && result_ready &&
      (result_fo_distance <= 3'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      result_seq_reg   <= {SEQ_W{1'b0}};
      resulted_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (result_start) begin
        result_seq_reg <= result_seq_reg + 1'b1;
      end
      if (res_valid && res_last) begin
        resulted_seq_reg <= resulted_seq_reg + 1'b1;
      end
    end
  end

  ipr_det_result u_result (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (result_start),
      .parity        (result_seq_reg[0]),
      .pre_first     (rec_pre_first[result_index]),
      .pre_count     (rec_pre_count[result_index]),
      .dec           (rec_dec[result_index]),
      .fft_log2      (rec_fft_log2[result_index]),
      .log2n         (rec_log2n[result_index]),
      .ready         (result_ready),
      .best_rd_en    (best_rd_en),
      .best_rd_parity(best_rd_parity),
      .best_rd_index (best_rd_index),
      .best_rd_detect(best_rd_detect),
      .best_rd_power (best_rd_power),
      .best_rd_t256  (best_rd_t256),
      .res_valid     (res_valid),
      .res_last      (res_last),
      .res_write     (res_write),
      .res_index     (res_index),
      .res_detect    (res_detect),
      .res_delay     (res_delay),
      .res_power     (res_power)
  );

  // frequency occasion lines
  ipr_det_emit u_emit (
      .clk        (clk),
      .rst_n      (rst_n),
      .open_valid (ctx_valid_reg),
      .open_seq   (fo_seq_reg),
      .open_first (!fo_open_reg),
      .open_end   (ctx_end),
      .open_last  (rec_last[ctx_index_reg]),
      .open_tag   (rec_tag[ctx_index_reg]),
      .open_fo    (rec_fo[ctx_index_reg]),
      .open_npre  (ctx_rd_hdr[`IPR_CX_NPRE]),
      .open_exp   (rec_exp[ctx_index_reg]),
      .noise_valid(level_step_reg[0]),
      .noise_seq  (rec_fo_seq[noise_index_reg]),
      .noise_first(rec_fo_first[noise_index_reg]),
      .noise_end  (rec_fo_end[noise_index_reg]),
      .noise_value(noise_reg),
      .noise_exp  (rec_exp[noise_index_reg]),
      .res_valid  (res_valid),
      .res_last   (res_last),
      .res_write  (res_write),
      .res_seq    (rec_fo_seq[output_index]),
      .res_end    (rec_fo_end[output_index]),
      .res_index  (res_index),
      .res_detect (res_detect),
      .res_delay  (res_delay),
      .res_power  (res_power),
      .res_exp    (rec_exp[output_index]),
      .emit_seq   (emit_seq),
      .dr_valid   (dr_valid),
      .dr_tag     (dr_tag),
      .dr_fo      (dr_fo),
      .dr_pre     (dr_pre),
      .dr_detect  (dr_detect),
      .dr_delay   (dr_delay),
      .dr_power   (dr_power),
      .dr_fo_valid(dr_fo_valid),
      .dr_fo_tag  (dr_fo_tag),
      .dr_fo_index(dr_fo_index),
      .dr_noise   (dr_noise),
      .dr_exp     (dr_exp),
      .dr_occ_done(dr_occ_done),
      .dr_occ_tag (dr_occ_tag)
  );

  // a new frequency occasion may need a ring entry, so two are kept spare
  assign pf_ready = rst_n && !ctx_valid_reg && (prep_seq_reg == accept_seq_reg) &&
      (in_flight < NREC) && (fo_in_flight < 3'd6);
  assign ctx_rd_tag = ctx_valid_reg ? ctx_tag_reg : pf_tag;

  wire unused_ok = &{
      1'b0,
      mean_full[47:32],
      div_busy,
      alpha_low_reg[7:0],
      beta_low_reg[7:0],
      ctx_rd_hdr,
      ctx_rd_ax
  };

endmodule
