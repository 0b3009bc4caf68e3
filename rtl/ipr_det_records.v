`include "ipr_defs.vh"

module ipr_det_records (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          accept,
    input  wire [                   2:0] accept_index,
    input  wire [        `IPR_TAG_W-1:0] pf_tag,
    input  wire [         `IPR_FO_W-1:0] pf_fo,
    input  wire [  `IPR_ROOT_SLOT_W-1:0] pf_root,
    input  wire [    `IPR_PB_ADDR_W-1:0] pf_base,
    input  wire [   `IPR_FFT_LOG2_W-1:0] pf_log2n,
    input  wire [        `IPR_EXP_W-1:0] pf_exp,
    input  wire [   `IPR_PROF_SUM_W-1:0] pf_sum,
    input  wire                          pf_last,
    input  wire                          pf_pass,
    output wire [        `IPR_TAG_W-1:0] ctx_rd_tag,
    input  wire [         `IPR_CX_W-1:0] ctx_rd_hdr,
    input  wire [         `IPR_AX_W-1:0] ctx_rd_ax,
    output wire                          ctx_valid,
    output wire [                   2:0] fo_seq,
    output wire                          open_first,
    output wire                          open_end,
    output wire                          open_last,
    output wire [        `IPR_TAG_W-1:0] open_tag,
    output wire [         `IPR_FO_W-1:0] open_fo,
    output wire [       `IPR_NPRE_W-1:0] open_npre,
    output wire [        `IPR_EXP_W-1:0] open_exp,
    output wire [          `IPR_K_W-1:0] open_k,
    output wire                          open_pass,
    input  wire                          prep_start,
    input  wire [                   2:0] prep_index,
    input  wire [                   1:0] prep_set,
    input  wire [       `IPR_NPRE_W-1:0] prep_first,
    input  wire                          prep_stop,
    input  wire [                   2:0] walk_index,
    input  wire [       `IPR_NPRE_W-1:0] walk_pre_count,
    input  wire [        `IPR_WIN_W-1:0] walk_win_count,
    output wire [        `IPR_TAG_W-1:0] prep_tag,
    output wire [  `IPR_ROOT_SLOT_W-1:0] prep_root,
    output wire [       `IPR_NPRE_W-1:0] prep_npre,
    output wire [      `IPR_LCODE_W-1:0] prep_lcode,
    output wire [   `IPR_FFT_LOG2_W-1:0] prep_log2n,
    output wire                          prep_fo_first,
    input  wire [                   2:0] pass_index,
    output wire [                   1:0] pass_set,
    output wire [    `IPR_PB_ADDR_W-1:0] pass_base,
    output wire [   `IPR_FFT_LOG2_W-1:0] pass_log2n,
    output wire [      `IPR_LEVEL_W-1:0] pass_alpha_level,
    input  wire                          scan_done,
    input  wire [                   2:0] scan_index,
    input  wire [  `IPR_NOISE_SUM_W-1:0] noise_sum,
    input  wire [`IPR_NOISE_COUNT_W-1:0] noise_count,
    output wire                          noise_valid,
    output wire                          noise_done,
    output wire [      `IPR_NOISE_W-1:0] noise_value,
    output wire [                   2:0] noise_fo_seq,
    output wire                          noise_fo_first,
    output wire                          noise_fo_end,
    output wire [        `IPR_EXP_W-1:0] noise_exp,
    input  wire [                   2:0] window_index,
    output wire [                   1:0] window_set,
    output wire [        `IPR_WIN_W-1:0] window_count,
    output wire [      `IPR_LCODE_W-1:0] window_lcode,
    output wire [   `IPR_FFT_LOG2_W-1:0] window_log2n,
    output wire [        `IPR_DEC_W-1:0] window_dec,
    output wire [   `IPR_FFT_LOG2_W-1:0] window_fft_log2,
    input  wire [                   2:0] mask_index,
    output wire [        `IPR_WIN_W-1:0] mask_count,
    output wire [      `IPR_LCODE_W-1:0] mask_lcode,
    output wire [   `IPR_FFT_LOG2_W-1:0] mask_log2n,
    output wire [      `IPR_LEVEL_W-1:0] mask_beta_level,
    output wire                          mask_skirt,
    output wire [         `IPR_FO_W-1:0] mask_fo,
    output wire [  `IPR_ROOT_SLOT_W-1:0] mask_root,
    output wire [        `IPR_EXP_W-1:0] mask_exp,
    input  wire [                   2:0] result_index,
    output wire [       `IPR_NPRE_W-1:0] result_pre_first,
    output wire [       `IPR_NPRE_W-1:0] result_pre_count,
    output wire [        `IPR_DEC_W-1:0] result_dec,
    output wire [   `IPR_FFT_LOG2_W-1:0] result_fft_log2,
    output wire [   `IPR_FFT_LOG2_W-1:0] result_log2n,
    output wire [                   2:0] result_fo_seq,
    output wire [  `IPR_ROOT_SLOT_W-1:0] result_root,
    output wire [`IPR_GAMMA_LEVEL_W-1:0] result_gamma_level,
    input  wire [                   2:0] output_index,
    output wire [                   2:0] output_fo_seq,
    output wire                          output_fo_end,
    output wire [        `IPR_EXP_W-1:0] output_exp
);

  localparam TW = `IPR_TAG_W;
  localparam EW = `IPR_EXP_W;
  localparam NREC = 8;

  // written at acceptance and filled in along the stages
  reg [TW-1:0] rec_tag[0:NREC-1];
  reg [`IPR_FO_W-1:0] rec_fo[0:NREC-1];
  reg [`IPR_ROOT_SLOT_W-1:0] rec_root[0:NREC-1];
  reg [`IPR_PB_ADDR_W-1:0] rec_base[0:NREC-1];
  reg [`IPR_FFT_LOG2_W-1:0] rec_log2n[0:NREC-1];
  reg [EW-1:0] rec_exp[0:NREC-1];
  reg [`IPR_PROF_SUM_W-1:0] rec_sum[0:NREC-1];
  reg rec_last[0:NREC-1];
  reg [`IPR_LCODE_W-1:0] rec_lcode[0:NREC-1];
  reg [`IPR_DEC_W-1:0] rec_dec[0:NREC-1];
  reg [`IPR_FFT_LOG2_W-1:0] rec_fft_log2[0:NREC-1];
  reg [`IPR_NPRE_W-1:0] rec_npre[0:NREC-1];
  reg [`IPR_FACTOR_W-1:0] rec_beta[0:NREC-1];
  reg [2:0] rec_fo_seq[0:NREC-1];
  reg rec_fo_first[0:NREC-1];
  reg rec_fo_end[0:NREC-1];
  reg [1:0] rec_set[0:NREC-1];
  reg [`IPR_NPRE_W-1:0] rec_pre_first[0:NREC-1];
  reg [`IPR_NPRE_W-1:0] rec_pre_count[0:NREC-1];
  reg [`IPR_WIN_W-1:0] rec_win_count[0:NREC-1];
  reg [`IPR_PROF_W-1:0] rec_mean[0:NREC-1];
  reg [`IPR_LEVEL_W-1:0] rec_alpha_level[0:NREC-1];
  reg [`IPR_LEVEL_W-1:0] rec_beta_level[0:NREC-1];
  reg rec_pass[0:NREC-1];
  reg [`IPR_K_W-1:0] rec_k[0:NREC-1];
  reg [`IPR_GAMMA_W-1:0] rec_gamma[0:NREC-1];
  reg [`IPR_GAMMA_LEVEL_W-1:0] rec_gamma_level[0:NREC-1];

  reg ctx_valid_reg;
  reg [2:0] ctx_index_reg;
  reg [TW-1:0] ctx_tag_reg;
  reg fo_open_reg;
  reg [2:0] fo_seq_reg;

  // context read and frequency occasion boundaries
  wire [`IPR_NROOT_W-1:0] ctx_nroot = ctx_rd_hdr[`IPR_CX_NROOT];
  wire ctx_end = rec_last[ctx_index_reg] || ({1'b0, rec_root[ctx_index_reg]} >= ctx_nroot - 7'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= 1'b0;
      fo_open_reg   <= 1'b0;
      fo_seq_reg    <= 3'd0;
    end else begin
      ctx_valid_reg <= accept;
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
      rec_fo[accept_index]    <= pf_fo;
      rec_root[accept_index]  <= pf_root;
      rec_base[accept_index]  <= pf_base;
      rec_log2n[accept_index] <= pf_log2n;
      rec_exp[accept_index]   <= pf_exp;
      rec_sum[accept_index]   <= pf_sum;
      rec_last[accept_index]  <= pf_last;
      rec_pass[accept_index]  <= pf_pass;
    end
    // The tag is stored a clock late, so that pf_tag drives only the context
    // read port and its register on its way through. Preparation never
    // starts in this clock.
    if (ctx_valid_reg) begin
      rec_tag[ctx_index_reg]      <= ctx_tag_reg;
      rec_lcode[ctx_index_reg]    <= ctx_rd_hdr[`IPR_CX_LCODE];
      rec_dec[ctx_index_reg]      <= ctx_rd_hdr[`IPR_CX_DEC];
      rec_fft_log2[ctx_index_reg] <= ctx_rd_hdr[`IPR_CX_FFT_LOG2];
      rec_npre[ctx_index_reg]     <= ctx_rd_hdr[`IPR_CX_NPRE];
      rec_beta[ctx_index_reg]     <= ctx_rd_ax[`IPR_AX_BETA];
      rec_gamma[ctx_index_reg]    <= ctx_rd_ax[`IPR_AX_GAMMA];
      rec_k[ctx_index_reg]        <= ctx_rd_hdr[`IPR_CX_K];
      rec_fo_seq[ctx_index_reg]   <= fo_seq_reg;
      rec_fo_first[ctx_index_reg] <= !fo_open_reg;
      rec_fo_end[ctx_index_reg]   <= ctx_end;
    end
    if (prep_start) begin
      rec_set[prep_index]       <= prep_set;
      rec_pre_first[prep_index] <= prep_first;
    end
    if (prep_stop) begin
      rec_pre_count[walk_index] <= walk_pre_count;
      rec_win_count[walk_index] <= walk_win_count;
    end
  end

  // alpha level from the mean bin, two 16 by 16 products and one add
  wire [`IPR_FFT_LOG2_W-1:0] ctx_log2n = rec_log2n[ctx_index_reg];
  wire [`IPR_PROF_SUM_W-1:0] mean_full = rec_sum[ctx_index_reg] >> ctx_log2n;
  reg [2:0] alpha_step_reg;
  reg [2:0] alpha_index_reg[0:2];
  reg [`IPR_FACTOR_W-1:0] alpha_reg;
  reg [`IPR_PROF_W-1:0] mean_reg;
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

  // profile noise floor by the iterative divider, then the beta level. The
  // divider runs even when no bin is below the alpha level and its quotient is
  // then replaced by the mean, so the level is ready at the same cycle.
  reg [2:0] noise_index_reg;
  reg noise_empty_reg;
  reg [3:0] level_step_reg;
  reg [`IPR_NOISE_W-1:0] noise_reg;
  reg [31:0] beta_low_reg;
  reg [31:0] beta_high_reg;
  reg [39:0] gamma_low_reg;
  reg [39:0] gamma_high_reg;
  wire div_busy;
  wire div_done;
  wire [`IPR_NOISE_W-1:0] div_quotient;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_step_reg <= 4'd0;
    end else begin
      level_step_reg <= {level_step_reg[2:0], div_done};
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
    beta_low_reg   <= rec_beta[noise_index_reg] * noise_reg[15:0];
    beta_high_reg  <= rec_beta[noise_index_reg] * noise_reg[31:16];
    gamma_low_reg  <= rec_gamma[noise_index_reg] * noise_reg[15:0];
    gamma_high_reg <= rec_gamma[noise_index_reg] * noise_reg[31:16];
    if (level_step_reg[2]) begin
      rec_beta_level[noise_index_reg]  <= {beta_high_reg, 8'd0} + {16'd0, beta_low_reg[31:8]};
      rec_gamma_level[noise_index_reg] <= {gamma_high_reg, 8'd0} + {16'd0, gamma_low_reg[39:8]};
    end
  end

  ipr_div_iter #(
      .NUM_W(`IPR_NOISE_SUM_W),
      .DEN_W(`IPR_NOISE_COUNT_W),
      .QUO_W(`IPR_NOISE_W)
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

  assign ctx_rd_tag         = ctx_valid_reg ? ctx_tag_reg : pf_tag;
  assign ctx_valid          = ctx_valid_reg;
  assign fo_seq             = fo_seq_reg;
  assign open_first         = !fo_open_reg;
  assign open_end           = ctx_end;
  assign open_last          = rec_last[ctx_index_reg];
  assign open_tag           = ctx_tag_reg;
  assign open_fo            = rec_fo[ctx_index_reg];
  assign open_npre          = ctx_rd_hdr[`IPR_CX_NPRE];
  assign open_exp           = rec_exp[ctx_index_reg];
  assign open_k             = ctx_rd_hdr[`IPR_CX_K];
  assign open_pass          = rec_pass[ctx_index_reg];

  assign prep_tag           = rec_tag[prep_index];
  assign prep_root          = rec_root[prep_index];
  assign prep_npre          = rec_npre[prep_index];
  assign prep_lcode         = rec_lcode[prep_index];
  assign prep_log2n         = rec_log2n[prep_index];
  assign prep_fo_first      = rec_fo_first[prep_index];

  assign pass_set           = rec_set[pass_index];
  assign pass_base          = rec_base[pass_index];
  assign pass_log2n         = rec_log2n[pass_index];
  assign pass_alpha_level   = rec_alpha_level[pass_index];

  assign noise_valid        = level_step_reg[0];
  assign noise_done         = level_step_reg[3];
  assign noise_value        = noise_reg;
  assign noise_fo_seq       = rec_fo_seq[noise_index_reg];
  assign noise_fo_first     = rec_fo_first[noise_index_reg];
  assign noise_fo_end       = rec_fo_end[noise_index_reg];
  assign noise_exp          = rec_exp[noise_index_reg];

  assign window_set         = rec_set[window_index];
  assign window_count       = rec_win_count[window_index];
  assign window_lcode       = rec_lcode[window_index];
  assign window_log2n       = rec_log2n[window_index];
  assign window_dec         = rec_dec[window_index];
  assign window_fft_log2    = rec_fft_log2[window_index];

  assign mask_count         = rec_win_count[mask_index];
  assign mask_lcode         = rec_lcode[mask_index];
  assign mask_log2n         = rec_log2n[mask_index];
  assign mask_beta_level    = rec_beta_level[mask_index];
  assign mask_skirt         = rec_pass[mask_index] && (rec_k[mask_index] != {`IPR_K_W{1'b0}});
  assign mask_fo            = rec_fo[mask_index];
  assign mask_root          = rec_root[mask_index];
  assign mask_exp           = rec_exp[mask_index];

  assign result_pre_first   = rec_pre_first[result_index];
  assign result_pre_count   = rec_pre_count[result_index];
  assign result_dec         = rec_dec[result_index];
  assign result_fft_log2    = rec_fft_log2[result_index];
  assign result_log2n       = rec_log2n[result_index];
  assign result_fo_seq      = rec_fo_seq[result_index];
  assign result_root        = rec_root[result_index];
  assign result_gamma_level = rec_gamma_level[result_index];

  assign output_fo_seq      = rec_fo_seq[output_index];
  assign output_fo_end      = rec_fo_end[output_index];
  assign output_exp         = rec_exp[output_index];

  wire unused_ok = &{1'b0, mean_full[47:32], div_busy, alpha_low_reg[7:0], beta_low_reg[7:0],
                     gamma_low_reg[7:0],
                     ctx_rd_hdr, ctx_rd_ax};

endmodule
