`include "ipr_defs.vh"

module ipr_det_result (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          start,
    input  wire                          parity,
    input  wire [       `IPR_NPRE_W-1:0] pre_first,
    input  wire [       `IPR_NPRE_W-1:0] pre_count,
    input  wire [        `IPR_DEC_W-1:0] dec,
    input  wire [   `IPR_FFT_LOG2_W-1:0] fft_log2,
    input  wire [   `IPR_FFT_LOG2_W-1:0] log2n,
    input  wire [  `IPR_ROOT_SLOT_W-1:0] root,
    input  wire [`IPR_GAMMA_LEVEL_W-1:0] gamma_level,
    output wire                          ready,
    output wire                          best_rd_en,
    output wire                          best_rd_parity,
    output wire [  `IPR_PRE_INDEX_W-1:0] best_rd_index,
    input  wire                          best_rd_detect,
    input  wire [       `IPR_PROF_W-1:0] best_rd_power,
    input  wire [       `IPR_T256_W-1:0] best_rd_t256,
    input  wire                          best_rd_main,
    input  wire [   `IPR_PROF_BIN_W-1:0] best_rd_bin,
    input  wire [     `IPR_POS256_W-1:0] best_rd_pos,
    output wire                          res_valid,
    output wire                          res_last,
    output wire                          res_write,
    output wire [  `IPR_PRE_INDEX_W-1:0] res_index,
    output wire                          res_detect,
    output wire [      `IPR_DELAY_W-1:0] res_delay,
    output wire [      `IPR_POWER_W-1:0] res_power,
    output wire                          res_cand,
    output wire [  `IPR_ROOT_SLOT_W-1:0] res_root,
    output wire [   `IPR_PROF_BIN_W-1:0] res_bin,
    output wire [     `IPR_POS256_W-1:0] res_pos
);

  localparam PW = `IPR_PROF_W;

  reg running_reg;
  reg [`IPR_NPRE_W-1:0] count_reg;
  reg [`IPR_NPRE_W-1:0] total_reg;
  reg [`IPR_NPRE_W-1:0] first_reg;
  reg parity_reg;
  reg [`IPR_DEC_W-1:0] dec_reg;
  reg [`IPR_FFT_LOG2_W-1:0] fft_log2_reg;
  reg [`IPR_FFT_LOG2_W-1:0] log2n_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] root_reg;
  reg [`IPR_GAMMA_LEVEL_W-1:0] gamma_reg;

  // one preamble a clock, an empty profile sends one token that writes nothing
  wire take = start && !running_reg;
  wire issue_last = (count_reg == total_reg - 7'd1) || (total_reg == 7'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      count_reg   <= 7'd0;
    end else if (take) begin
      running_reg <= 1'b1;
      count_reg   <= 7'd0;
    end else if (running_reg) begin
      count_reg <= count_reg + 7'd1;
      if (issue_last) begin
        running_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      total_reg    <= pre_count;
      first_reg    <= pre_first;
      parity_reg   <= parity;
      dec_reg      <= dec;
      fft_log2_reg <= fft_log2;
      log2n_reg    <= log2n;
      root_reg     <= root;
      gamma_reg    <= gamma_level;
    end
  end

  // best peak read
  reg r0_valid_reg;
  reg r0_last_reg;
  reg r0_write_reg;
  reg [`IPR_PRE_INDEX_W-1:0] r0_index_reg;
  reg [`IPR_DEC_W-1:0] r0_dec_reg;
  reg [`IPR_FFT_LOG2_W-1:0] r0_fft_log2_reg;
  reg [`IPR_FFT_LOG2_W-1:0] r0_log2n_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] r0_root_reg;
  reg [`IPR_GAMMA_LEVEL_W-1:0] r0_gamma_reg;
  wire [`IPR_NPRE_W-1:0] store_index = first_reg + count_reg;

  always @(posedge clk) begin
    r0_valid_reg    <= running_reg && rst_n;
    r0_last_reg     <= issue_last;
    r0_write_reg    <= (total_reg != 7'd0);
    r0_index_reg    <= store_index[5:0];
    r0_dec_reg      <= dec_reg;
    r0_fft_log2_reg <= fft_log2_reg;
    r0_log2n_reg    <= log2n_reg;
    r0_root_reg     <= root_reg;
    r0_gamma_reg    <= gamma_reg;
  end

  // delay in 1/16 sample: scale by D first
  reg r1_valid_reg;
  reg r1_last_reg;
  reg r1_write_reg;
  reg [`IPR_PRE_INDEX_W-1:0] r1_index_reg;
  reg r1_detect_reg;
  reg [PW-1:0] r1_power_reg;
  reg [24:0] r1_scaled_reg;
  reg [`IPR_FFT_LOG2_W-1:0] r1_fft_log2_reg;
  reg [`IPR_FFT_LOG2_W-1:0] r1_log2n_reg;
  reg r1_cand_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] r1_root_reg;
  reg [`IPR_PROF_BIN_W-1:0] r1_bin_reg;
  reg [`IPR_POS256_W-1:0] r1_pos_reg;
  wire [`IPR_POS256_W-1:0] pos_mask = ~({`IPR_POS256_W{1'b1}} << ({1'b0, r0_log2n_reg} + 5'd8));
  wire [24:0] t256_wide = {4'd0, best_rd_t256};
  wire [24:0] t256_triple = t256_wide + {t256_wide[23:0], 1'b0};

  always @(posedge clk) begin
    r1_valid_reg    <= r0_valid_reg && rst_n;
    r1_last_reg     <= r0_last_reg;
    r1_write_reg    <= r0_write_reg;
    r1_index_reg    <= r0_index_reg;
    r1_detect_reg   <= best_rd_detect;
    r1_power_reg    <= best_rd_power;
    r1_fft_log2_reg <= r0_fft_log2_reg;
    r1_log2n_reg    <= r0_log2n_reg;
    r1_cand_reg     <= best_rd_detect && best_rd_main && ({16'd0, best_rd_power} >= r0_gamma_reg);
    r1_root_reg     <= r0_root_reg;
    r1_bin_reg      <= best_rd_bin;
    r1_pos_reg      <= best_rd_pos & pos_mask;
    case (r0_dec_reg)
      `IPR_DEC_1: r1_scaled_reg <= t256_wide;
      `IPR_DEC_2: r1_scaled_reg <= {t256_wide[23:0], 1'b0};
      `IPR_DEC_3: r1_scaled_reg <= t256_triple;
      default:    r1_scaled_reg <= {t256_triple[22:0], 2'b00};
    endcase
  end

  // then by the bin size, rounded
  wire [4:0] up_shift = {1'b0, r1_fft_log2_reg} - {1'b0, r1_log2n_reg} - 5'd4;
  wire [4:0] down_shift = {1'b0, r1_log2n_reg} + 5'd4 - {1'b0, r1_fft_log2_reg};
  wire scale_up = ({1'b0, r1_fft_log2_reg} >= {1'b0, r1_log2n_reg} + 5'd4);
  wire [47:0] delay_up = {23'd0, r1_scaled_reg} << up_shift;
  wire [25:0] delay_round = {1'b0, r1_scaled_reg} + ((26'd1 << down_shift) >> 1);
  wire [25:0] delay_down = delay_round >> down_shift;
  reg r2_valid_reg;
  reg r2_last_reg;
  reg r2_write_reg;
  reg [`IPR_PRE_INDEX_W-1:0] r2_index_reg;
  reg r2_detect_reg;
  reg [PW-1:0] r2_power_reg;
  reg [`IPR_DELAY_W-1:0] r2_delay_reg;
  reg r2_cand_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] r2_root_reg;
  reg [`IPR_PROF_BIN_W-1:0] r2_bin_reg;
  reg [`IPR_POS256_W-1:0] r2_pos_reg;

  always @(posedge clk) begin
    r2_valid_reg  <= r1_valid_reg && rst_n;
    r2_last_reg   <= r1_last_reg;
    r2_write_reg  <= r1_write_reg;
    r2_index_reg  <= r1_index_reg;
    r2_detect_reg <= r1_detect_reg;
    r2_power_reg  <= r1_detect_reg ? r1_power_reg : {PW{1'b0}};
    r2_cand_reg   <= r1_cand_reg;
    r2_root_reg   <= r1_root_reg;
    r2_bin_reg    <= r1_bin_reg;
    r2_pos_reg    <= r1_pos_reg;
    if (!r1_detect_reg) begin
      r2_delay_reg <= {`IPR_DELAY_W{1'b0}};
    end else begin
      r2_delay_reg <= scale_up ? delay_up[`IPR_DELAY_W-1:0] : delay_down[`IPR_DELAY_W-1:0];
    end
  end

  assign ready          = !running_reg;
  assign best_rd_en     = running_reg;
  assign best_rd_parity = parity_reg;
  assign best_rd_index  = count_reg[5:0];
  assign res_valid      = r2_valid_reg;
  assign res_last       = r2_last_reg;
  assign res_write      = r2_write_reg;
  assign res_index      = r2_index_reg;
  assign res_detect     = r2_detect_reg;
  assign res_delay      = r2_delay_reg;
  assign res_power      = r2_power_reg;
  assign res_cand       = r2_cand_reg;
  assign res_root       = r2_root_reg;
  assign res_bin        = r2_bin_reg;
  assign res_pos        = r2_pos_reg;

  wire unused_ok = &{1'b0, delay_up[47:`IPR_DELAY_W], delay_down[25:`IPR_DELAY_W], store_index[6]};

endmodule
