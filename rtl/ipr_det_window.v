`include "ipr_defs.vh"

module ipr_det_window #(
    parameter PIECE_W = 3 * `IPR_PROF_W + `IPR_PROF_BIN_W + 5,
    parameter LIST_W  = 2 * `IPR_WIN_W + 2 * `IPR_PROF_BIN_W + 2 * `IPR_T256_W + 2 * `IPR_GAP_W + 1,
    parameter CAND_W  = 2 * `IPR_PROF_W + `IPR_PROF_BIN_W + 2,
    parameter EDGE_W  = `IPR_PROF_W + 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [                1:0] set,
    input  wire                       parity,
    input  wire [     `IPR_WIN_W-1:0] count,
    input  wire [   `IPR_LCODE_W-1:0] lcode,
    input  wire [`IPR_FFT_LOG2_W-1:0] log2n,
    input  wire [     `IPR_DEC_W-1:0] dec,
    input  wire [`IPR_FFT_LOG2_W-1:0] fft_log2,
    output wire                       ready,
    output wire                       release_set,
    output wire                       list_rd_en,
    output wire [                1:0] list_rd_set,
    output wire [     `IPR_WIN_W-1:0] list_rd_index,
    input  wire [         LIST_W-1:0] list_rd_data,
    output wire                       look_en,
    output wire [                1:0] look_set,
    output wire [`IPR_PROF_BIN_W-1:0] look_end,
    output wire [`IPR_PROF_BIN_W-1:0] look_start,
    input  wire [     `IPR_WIN_W-1:0] look_target,
    input  wire                       look_target_valid,
    input  wire [     `IPR_WIN_W-1:0] look_previous,
    input  wire [    `IPR_T256_W-1:0] look_previous_len,
    input  wire                       look_previous_valid,
    output wire                       piece_rd_en,
    output wire                       piece_rd_parity,
    output wire [                1:0] piece_rd_quarter,
    output wire [     `IPR_WIN_W-1:0] piece_rd_id,
    input  wire [        PIECE_W-1:0] piece_rd_data,
    input  wire [      8*PIECE_W-1:0] heads,
    input  wire [                7:0] heads_at_boundary,
    input  wire [                7:0] heads_owned,
    input  wire [  8*`IPR_PROF_W-1:0] first_powers,
    input  wire [  8*`IPR_PROF_W-1:0] last_powers,
    input  wire [       8*CAND_W-1:0] before_cands,
    input  wire [       8*EDGE_W-1:0] after_edges,
    output wire                       peak_valid,
    output wire                       peak_last,
    output wire                       peak_found,
    output wire [    `IPR_PROF_W-1:0] peak_power,
    output wire [`IPR_PROF_BIN_W-1:0] peak_bin,
    output wire [     `IPR_WIN_W-1:0] peak_finder,
    output wire [     `IPR_WIN_W-1:0] peak_holder,
    output wire [    `IPR_T256_W-1:0] peak_t256,
    output wire [  `IPR_POS256_W-1:0] peak_pos
);

  localparam PW = `IPR_PROF_W;
  localparam BW = `IPR_PROF_BIN_W;
  localparam TW = `IPR_T256_W;
  localparam GW = `IPR_GAP_W;

  // window fields carried along, from the lowest bit
  localparam C_PREVIOUS_VALID = 0;
  localparam C_PREVIOUS_LEN = C_PREVIOUS_VALID + 1;
  localparam C_PREVIOUS = C_PREVIOUS_LEN + TW;
  localparam C_TARGET_VALID = C_PREVIOUS + `IPR_WIN_W;
  localparam C_TARGET = C_TARGET_VALID + 1;
  localparam C_WIDE = C_TARGET + `IPR_WIN_W;
  localparam C_LEN = C_WIDE + 1;
  localparam C_POS = C_LEN + TW;
  localparam C_START = C_POS + TW;
  localparam C_ID = C_START + BW;
  localparam C_LAST = C_ID + `IPR_WIN_W;
  localparam C_GAP_AFTER = C_LAST + BW;
  localparam C_GAP_BEFORE = C_GAP_AFTER + GW;
  localparam CTX_W = C_GAP_BEFORE + GW;

  // piece records: flags, then the bin, the maximum and its neighbours
  localparam PEAK_W = PIECE_W - 1;
  localparam P_AFTER_GAP = BW + 3 * PW;
  localparam P_AFTER = P_AFTER_GAP + 1;
  localparam P_BEFORE_GAP = P_AFTER + 1;
  localparam P_BEFORE = P_BEFORE_GAP + 1;

  // steps to a bin of no window: gap, after, before
  localparam STEP_W = 3;
  // a set is free once the lookups of the last window have been issued
  localparam RELEASE_DELAY = 3;

  reg running_reg;
  reg [`IPR_WIN_W-1:0] issue_reg;
  reg [`IPR_WIN_W-1:0] count_reg;
  reg [1:0] set_reg;
  reg parity_reg;
  reg [`IPR_LCODE_W-1:0] lcode_reg;
  reg [`IPR_FFT_LOG2_W-1:0] log2n_reg;
  reg [`IPR_DEC_W-1:0] dec_reg;
  reg [`IPR_FFT_LOG2_W-1:0] fft_log2_reg;
  reg [RELEASE_DELAY-1:0] release_reg;
  reg [5:0] in_flight_reg;

  wire [3:0] quarter_shift = log2n_reg - 4'd2;
  wire [`IPR_PROF_BIN_W-1:0] offset_mask = (11'd1 << quarter_shift) - 11'd1;
  wire issue_last = running_reg && (issue_reg == count_reg - 8'd1 || count_reg == 8'd0);
  wire take = start && !running_reg;

  // one window a clock from the list, an empty profile sends one token that finds nothing
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg   <= 1'b0;
      issue_reg     <= 8'd0;
      release_reg   <= {RELEASE_DELAY{1'b0}};
      in_flight_reg <= 6'd0;
    end else begin
      release_reg   <= {release_reg[RELEASE_DELAY-2:0], issue_last};
      in_flight_reg <= in_flight_reg + {5'd0, take} - {5'd0, peak_valid && peak_last};
      if (take) begin
        running_reg <= 1'b1;
        issue_reg   <= 8'd0;
      end else if (running_reg) begin
        issue_reg <= issue_reg + 8'd1;
        if (issue_last) begin
          running_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      count_reg    <= count;
      set_reg      <= set;
      parity_reg   <= parity;
      lcode_reg    <= lcode;
      log2n_reg    <= log2n;
      dec_reg      <= dec;
      fft_log2_reg <= fft_log2;
    end
  end

  // edge tolerance E256, floor(256 / D) >> (f - m - 1)
  reg [8:0] edge_base;
  reg [8:0] edge_reg;
  wire [3:0] edge_shift = fft_log2_reg - log2n_reg - 4'd1;

  always @(*) begin
    case (dec_reg)
      `IPR_DEC_1: edge_base = 9'd256;
      `IPR_DEC_2: edge_base = 9'd128;
      `IPR_DEC_3: edge_base = 9'd85;
      default:    edge_base = 9'd21;
    endcase
  end

  always @(posedge clk) begin
    edge_reg <= edge_base >> edge_shift;
  end

  assign list_rd_en    = running_reg;
  assign list_rd_set   = set_reg;
  assign list_rd_index = issue_reg;

  // stage 1: list entry and target lookups
  reg s1_valid_reg;
  reg [1:0] s1_lookup_set_reg;

  always @(posedge clk) begin
    s1_valid_reg      <= running_reg && rst_n;
    s1_lookup_set_reg <= set_reg;
  end

  wire [`IPR_WIN_W-1:0] list_id = list_rd_data[LIST_W-1-:8];
  wire [`IPR_WIN_W-1:0] list_owner = list_rd_data[LIST_W-9-:8];
  wire [`IPR_PROF_BIN_W-1:0] list_start = list_rd_data[LIST_W-17-:11];
  wire [`IPR_PROF_BIN_W-1:0] list_end = list_rd_data[LIST_W-28-:11];
  wire [`IPR_T256_W-1:0] list_pos = list_rd_data[LIST_W-39-:21];
  wire [`IPR_T256_W-1:0] list_len = list_rd_data[LIST_W-60-:21];
  wire [GW-1:0] list_gap_after = list_rd_data[GW+1+:GW];
  wire [GW-1:0] list_gap_before = list_rd_data[1+:GW];
  wire list_wide = list_rd_data[0];
  wire [`IPR_PROF_BIN_W-1:0] list_shifted = list_start >> quarter_shift;
  wire [`IPR_PROF_BIN_W-1:0] bin_mask = (11'd1 << log2n_reg) - 11'd1;

  assign look_en  = s1_valid_reg;
  assign look_set = s1_lookup_set_reg;
  assign look_end = list_end;
  assign look_start = list_start;

  // parity, last and empty flags run beside the window stages
  localparam FLAG_DEPTH = 31;
  reg [2:0] flag_reg[1:FLAG_DEPTH];
  reg [FLAG_DEPTH:1] flag_parity;
  integer depth;

  always @(*) begin
    for (depth = 1; depth <= FLAG_DEPTH; depth = depth + 1) begin
      flag_parity[depth] = flag_reg[depth][2];
    end
  end

  always @(posedge clk) begin
    flag_reg[1] <= {parity_reg, issue_last, count_reg == 8'd0};
    for (depth = 2; depth <= FLAG_DEPTH; depth = depth + 1) begin
      flag_reg[depth] <= flag_reg[depth-1];
    end
  end

  // stage 2: piece read in the quarter of the window start
  reg s2_valid_reg;
  reg [`IPR_WIN_W-1:0] s2_id_reg;
  reg [`IPR_WIN_W-1:0] s2_owner_reg;
  reg [`IPR_PROF_BIN_W-1:0] s2_start_reg;
  reg [`IPR_T256_W-1:0] s2_pos_reg;
  reg [`IPR_T256_W-1:0] s2_len_reg;
  reg s2_wide_reg;
  reg [1:0] s2_quarter_reg;
  reg [`IPR_PROF_BIN_W-1:0] s2_last_reg;
  reg [GW-1:0] s2_gap_after_reg;
  reg [GW-1:0] s2_gap_before_reg;

  always @(posedge clk) begin
    s2_valid_reg      <= s1_valid_reg && rst_n;
    s2_id_reg         <= list_id;
    s2_owner_reg      <= list_owner;
    s2_start_reg      <= list_start;
    s2_pos_reg        <= list_pos;
    s2_len_reg        <= list_len;
    s2_wide_reg       <= list_wide;
    s2_quarter_reg    <= list_shifted[1:0];
    s2_last_reg       <= (list_end - 11'd1) & bin_mask;
    s2_gap_after_reg  <= list_gap_after;
    s2_gap_before_reg <= list_gap_before;
  end

  assign piece_rd_en      = s2_valid_reg;
  assign piece_rd_quarter = s2_quarter_reg;
  assign piece_rd_parity  = flag_parity[2];
  assign piece_rd_id      = s2_owner_reg;

  // stage 3: which quarter heads continue the window, and a step left by the lanes
  reg s3_valid_reg;
  reg [CTX_W-1:0] s3_ctx_reg;
  reg [1:0] s3_quarter_reg;
  reg s3_cand_reg;
  wire [CAND_W-1:0] s2_cand = before_cands[CAND_W*{flag_parity[2], s2_quarter_reg}+:CAND_W];

  always @(posedge clk) begin
    s3_valid_reg <= s2_valid_reg && rst_n;
    s3_ctx_reg <= {
      s2_gap_before_reg,
      s2_gap_after_reg,
      s2_last_reg,
      s2_id_reg,
      s2_start_reg,
      s2_pos_reg,
      s2_len_reg,
      s2_wide_reg,
      look_target,
      look_target_valid,
      look_previous,
      look_previous_len,
      look_previous_valid
    };
    s3_quarter_reg <= s2_quarter_reg;
    s3_cand_reg <= s2_cand[CAND_W-1] && (s2_cand[2*PW+:BW] == s2_start_reg);
  end

  reg [4:0] follow;
  reg [1:0] next_quarter[1:4];
  integer step;

  always @(*) begin
    follow[0] = !piece_rd_data[PIECE_W-1];
    for (step = 1; step <= 4; step = step + 1) begin
      next_quarter[step] = s3_quarter_reg + step[1:0];
      follow[step] = follow[step-1] && !heads_at_boundary[{flag_parity[3], next_quarter[step]}] &&
          !heads[PIECE_W*{flag_parity[3], next_quarter[step]}+PIECE_W-1];
    end
  end

  // stages 4 to 7: one quarter head compared a stage, the first maximum wins
  reg c_valid_reg[0:4];
  reg [CTX_W-1:0] c_ctx_reg[0:4];
  reg [PEAK_W-1:0] c_best_reg[0:4];
  reg [3:0] c_take_reg[0:4];
  reg [1:0] c_quarter_reg[0:4];
  reg c_cand_reg[0:4];
  reg [CAND_W-1:0] x_cand_reg;
  reg [PEAK_W-1:0] c_head[1:4];
  reg [1:0] head_quarter[1:4];
  integer stage;

  always @(*) begin
    for (stage = 1; stage <= 4; stage = stage + 1) begin
      head_quarter[stage] = c_quarter_reg[stage-1] + stage[1:0];
      c_head[stage] = heads[PIECE_W*{flag_parity[3+stage], head_quarter[stage]}+:PEAK_W];
    end
  end

  always @(posedge clk) begin
    c_valid_reg[0]   <= s3_valid_reg && rst_n;
    c_ctx_reg[0]     <= s3_ctx_reg;
    c_best_reg[0]    <= piece_rd_data[PEAK_W-1:0];
    c_quarter_reg[0] <= s3_quarter_reg;
    c_cand_reg[0]    <= s3_cand_reg;
    x_cand_reg       <= before_cands[CAND_W*{flag_parity[7], c_quarter_reg[3]}+:CAND_W];
    for (step = 1; step <= 4; step = step + 1) begin
      c_take_reg[0][step-1] <= follow[step-1] &&
          !heads_at_boundary[{flag_parity[3], next_quarter[step]}];
    end
    for (stage = 1; stage <= 4; stage = stage + 1) begin
      c_valid_reg[stage]   <= c_valid_reg[stage-1] && rst_n;
      c_ctx_reg[stage]     <= c_ctx_reg[stage-1];
      c_quarter_reg[stage] <= c_quarter_reg[stage-1];
      c_cand_reg[stage]    <= c_cand_reg[stage-1];
      c_take_reg[stage]    <= c_take_reg[stage-1];
      if (c_take_reg[stage-1][stage-1] &&
          c_head[stage][2*PW+:PW] > c_best_reg[stage-1][2*PW+:PW]) begin
        c_best_reg[stage] <= c_head[stage];
      end else begin
        c_best_reg[stage] <= c_best_reg[stage-1];
      end
    end
  end

  // stage 8: neighbours across quarter edges, and the step to a bin of no window
  wire [PEAK_W-1:0] best = c_best_reg[4];
  wire [`IPR_PROF_BIN_W-1:0] best_bin = best[3*PW+:BW];
  wire [PW-1:0] best_power = best[2*PW+:PW];
  wire [`IPR_PROF_BIN_W-1:0] best_offset = best_bin & offset_mask;
  wire [`IPR_PROF_BIN_W-1:0] best_shifted = best_bin >> quarter_shift;
  wire [1:0] best_quarter = best_shifted[1:0];
  wire [1:0] left_quarter = best_quarter - 2'd1;
  wire [1:0] right_quarter = best_quarter + 2'd1;
  wire [PW-1:0] last_left = last_powers[PW*{flag_parity[8], left_quarter}+:PW];
  wire [PW-1:0] first_right = first_powers[PW*{flag_parity[8], right_quarter}+:PW];
  wire [PW-1:0] left_in_place = (best_offset == 11'd0) ? last_left : best[PW+:PW];
  wire [PW-1:0] right_in_place = (best_offset == offset_mask) ? first_right : best[0+:PW];
  wire [EDGE_W-1:0] next_edge = after_edges[EDGE_W*{flag_parity[8], best_quarter}+:EDGE_W];
  wire [CTX_W-1:0] c_ctx = c_ctx_reg[4];
  wire at_first = (best_bin == c_ctx[C_START+:BW]);
  wire at_last = !c_ctx[C_WIDE] && !c_ctx[C_TARGET_VALID] && (best_bin == c_ctx[C_LAST+:BW]);
  wire from_cand = at_first && c_cand_reg[4];
  wire edge_step = (best_offset == offset_mask);
  wire before_second = (best_offset == 11'd1);
  wire after_second = (best_offset == offset_mask - 11'd1);
  wire step_before = at_first && (best[P_BEFORE] || c_cand_reg[4]);
  wire step_after = !step_before && at_last && (edge_step ? next_edge[EDGE_W-1] : best[P_AFTER]);
  wire before_gap = from_cand ? x_cand_reg[CAND_W-2] : best[P_BEFORE_GAP];
  wire after_gap = edge_step ? next_edge[EDGE_W-2] :
      after_second ? heads_owned[{flag_parity[8], right_quarter}] : best[P_AFTER_GAP];
  reg n_valid_reg;
  reg [CTX_W-1:0] n_ctx_reg;
  reg [STEP_W-1:0] n_step_reg;
  reg [`IPR_PROF_BIN_W-1:0] n_bin_reg;
  reg [PW-1:0] n_centre_reg;
  reg [PW-1:0] n_left_reg;
  reg [PW-1:0] n_right_reg;

  always @(posedge clk) begin
    n_valid_reg <= c_valid_reg[4] && rst_n;
    n_ctx_reg   <= c_ctx;
    if (step_before) begin
      n_step_reg   <= {before_gap, 2'b01};
      n_bin_reg    <= (best_bin - 11'd1) & bin_mask;
      n_centre_reg <= from_cand ? x_cand_reg[PW+:PW] : left_in_place;
      n_left_reg   <= from_cand ? x_cand_reg[0+:PW] : before_second ? last_left : best[0+:PW];
      n_right_reg  <= best_power;
    end else if (step_after) begin
      n_step_reg   <= {after_gap, 2'b10};
      n_bin_reg    <= (best_bin + 11'd1) & bin_mask;
      n_centre_reg <= right_in_place;
      n_left_reg   <= best_power;
      n_right_reg  <= edge_step ? next_edge[0+:PW] : after_second ? first_right : best[PW+:PW];
    end else begin
      n_step_reg   <= {STEP_W{1'b0}};
      n_bin_reg    <= best_bin;
      n_centre_reg <= best_power;
      n_left_reg   <= left_in_place;
      n_right_reg  <= right_in_place;
    end
  end

  // stage 9: peak test, low halves of r - l, l - r and 2c - l
  localparam CARRY_W = 1 + STEP_W + CTX_W + `IPR_PROF_BIN_W + PW;
  localparam HALF = 16;
  reg p_valid_reg;
  reg [CARRY_W-1:0] p_carry_reg;
  reg [PW-1:HALF] p_left_high_reg;
  reg [PW-1:0] p_right_reg;
  reg [HALF:0] p_up_low_reg;
  reg [HALF:0] p_down_low_reg;
  reg [HALF:0] p_half_low_reg;
  wire n_found = (n_centre_reg > n_left_reg) && (n_centre_reg >= n_right_reg);

  always @(posedge clk) begin
    p_valid_reg    <= n_valid_reg && rst_n;
    p_carry_reg    <= {n_found, n_step_reg, n_ctx_reg, n_bin_reg, n_centre_reg};
    p_left_high_reg <= n_left_reg[PW-1:HALF];
    p_right_reg    <= n_right_reg;
    p_up_low_reg   <= {1'b0, n_right_reg[HALF-1:0]} - {1'b0, n_left_reg[HALF-1:0]};
    p_down_low_reg <= {1'b0, n_left_reg[HALF-1:0]} - {1'b0, n_right_reg[HALF-1:0]};
    p_half_low_reg <= {1'b0, n_centre_reg[HALF-2:0], 1'b0} - {1'b0, n_left_reg[HALF-1:0]};
  end

  // stage 10: high halves, sign and magnitude of the numerator
  wire [PW-1:HALF-1] centre_high = p_carry_reg[PW-1:HALF-1];
  wire [PW-HALF:0] up_high = {1'b0, p_right_reg[PW-1:HALF]} - {1'b0, p_left_high_reg} -
      {{(PW - HALF) {1'b0}}, p_up_low_reg[HALF]};
  wire [PW-HALF:0] down_high = {1'b0, p_left_high_reg} - {1'b0, p_right_reg[PW-1:HALF]} -
      {{(PW - HALF) {1'b0}}, p_down_low_reg[HALF]};
  wire [PW-HALF+1:0] half_high = {1'b0, centre_high} -
      {2'b00, p_left_high_reg} - {{(PW - HALF + 1) {1'b0}}, p_half_low_reg[HALF]};
  reg d_valid_reg;
  reg [CARRY_W-1:0] d_carry_reg;
  reg [PW-1:0] d_right_reg;
  reg [PW:0] d_num_reg;
  reg d_negative_reg;
  reg [PW+1:0] d_half_reg;

  always @(posedge clk) begin
    d_valid_reg <= p_valid_reg && rst_n;
    d_carry_reg <= p_carry_reg;
    d_right_reg <= p_right_reg;
    d_negative_reg <= up_high[PW-HALF];
    d_num_reg <= up_high[PW-HALF] ? {down_high, p_down_low_reg[HALF-1:0]} :
        {up_high, p_up_low_reg[HALF-1:0]};
    d_half_reg <= {half_high, p_half_low_reg[HALF-1:0]};
  end

  // stage 11: low half of the denominator, zero numerator
  reg e1_valid_reg;
  reg [CARRY_W-1:0] e1_carry_reg;
  reg [PW-1:HALF] e1_right_high_reg;
  reg [PW:0] e1_num_reg;
  reg e1_negative_reg;
  reg e1_zero_reg;
  reg [PW+1:HALF] e1_half_high_reg;
  reg [HALF:0] e1_den_low_reg;

  always @(posedge clk) begin
    e1_valid_reg      <= d_valid_reg && rst_n;
    e1_carry_reg      <= d_carry_reg;
    e1_right_high_reg <= d_right_reg[PW-1:HALF];
    e1_num_reg        <= d_num_reg;
    e1_negative_reg   <= d_negative_reg;
    e1_zero_reg       <= (d_num_reg == {(PW + 1) {1'b0}});
    e1_half_high_reg  <= d_half_reg[PW+1:HALF];
    e1_den_low_reg    <= {1'b0, d_half_reg[HALF-1:0]} - {1'b0, d_right_reg[HALF-1:0]};
  end

  // stage 12: high half of the denominator
  wire [PW-HALF+1:0] den_high = e1_half_high_reg - {2'b00, e1_right_high_reg} -
      {{(PW - HALF + 1) {1'b0}}, e1_den_low_reg[HALF]};
  reg e2_valid_reg;
  reg [CARRY_W-1:0] e2_carry_reg;
  reg [PW:0] e2_num_reg;
  reg e2_negative_reg;
  reg e2_zero_reg;
  reg [PW+2:0] e2_den_reg;

  always @(posedge clk) begin
    e2_valid_reg    <= e1_valid_reg && rst_n;
    e2_carry_reg    <= e1_carry_reg;
    e2_num_reg      <= e1_num_reg;
    e2_negative_reg <= e1_negative_reg;
    e2_zero_reg     <= e1_zero_reg;
    e2_den_reg      <= {den_high, e1_den_low_reg[HALF-1:0], 1'b0};
  end

  // stages 13 and 14: normalising shift, bit length of den >> 16 in two parts
  localparam UPPER_W = 10;
  localparam LOWER_W = PW + 3 - HALF - UPPER_W;
  wire [UPPER_W-1:0] den_upper = e2_den_reg[PW+2-:UPPER_W];
  wire [LOWER_W-1:0] den_lower = e2_den_reg[HALF+:LOWER_W];
  reg [3:0] upper_bits;
  reg [3:0] lower_bits;
  integer bit_index;

  always @(*) begin
    upper_bits = 4'd0;
    lower_bits = 4'd0;
    for (bit_index = 0; bit_index < UPPER_W; bit_index = bit_index + 1) begin
      if (den_upper[bit_index]) begin
        upper_bits = bit_index[3:0] + 4'd1;
      end
    end
    for (bit_index = 0; bit_index < LOWER_W; bit_index = bit_index + 1) begin
      if (den_lower[bit_index]) begin
        lower_bits = bit_index[3:0] + 4'd1;
      end
    end
  end

  reg e3_valid_reg;
  reg [CARRY_W-1:0] e3_carry_reg;
  reg [PW:0] e3_num_reg;
  reg e3_negative_reg;
  reg e3_zero_reg;
  reg [PW+2:0] e3_den_reg;
  reg [3:0] e3_upper_bits_reg;
  reg [3:0] e3_lower_bits_reg;

  always @(posedge clk) begin
    e3_valid_reg      <= e2_valid_reg && rst_n;
    e3_carry_reg      <= e2_carry_reg;
    e3_num_reg        <= e2_num_reg;
    e3_negative_reg   <= e2_negative_reg;
    e3_zero_reg       <= e2_zero_reg;
    e3_den_reg        <= e2_den_reg;
    e3_upper_bits_reg <= upper_bits;
    e3_lower_bits_reg <= lower_bits;
  end

  reg h_valid_reg;
  reg [CARRY_W-1:0] h_carry_reg;
  reg [PW:0] h_num_reg;
  reg h_negative_reg;
  reg h_zero_reg;
  reg [PW+2:0] h_den_reg;
  reg [5:0] h_shift_reg;

  always @(posedge clk) begin
    h_valid_reg <= e3_valid_reg && rst_n;
    h_carry_reg <= e3_carry_reg;
    h_num_reg <= e3_num_reg;
    h_negative_reg <= e3_negative_reg;
    h_zero_reg <= e3_zero_reg;
    h_den_reg <= e3_den_reg;
    h_shift_reg <= (e3_upper_bits_reg != 4'd0) ? {2'b00, e3_upper_bits_reg} + LOWER_W[5:0] :
        {2'b00, e3_lower_bits_reg};
  end

  wire h_found = h_carry_reg[CARRY_W-1];
  wire [STEP_W-1:0] h_step = h_carry_reg[CARRY_W-2-:STEP_W];
  wire [CTX_W-1:0] h_ctx = h_carry_reg[11+PW+:CTX_W];
  wire [`IPR_PROF_BIN_W-1:0] h_bin = h_carry_reg[PW+:11];
  wire [PW-1:0] h_power = h_carry_reg[PW-1:0];

  // stage 12: scaled operands, the quotient saturates at one half
  wire [PW+2:0] num_scaled = {2'b00, h_num_reg} >> h_shift_reg;
  wire [PW+2:0] den_scaled = h_den_reg >> h_shift_reg;
  reg q_valid_reg;
  reg q_found_reg;
  reg [STEP_W-1:0] q_step_reg;
  reg [CTX_W-1:0] q_ctx_reg;
  reg [`IPR_PROF_BIN_W-1:0] q_bin_reg;
  reg [PW-1:0] q_power_reg;
  reg q_negative_reg;
  reg q_zero_reg;
  reg [`IPR_INTERP_W-1:0] q_num_reg;
  reg [`IPR_INTERP_W-1:0] q_den_reg;

  always @(posedge clk) begin
    q_valid_reg    <= h_valid_reg && rst_n;
    q_found_reg    <= h_found;
    q_step_reg     <= h_step;
    q_ctx_reg      <= h_ctx;
    q_bin_reg      <= h_bin;
    q_power_reg    <= h_power;
    q_negative_reg <= h_negative_reg;
    q_zero_reg     <= h_zero_reg;
    q_num_reg      <= num_scaled[15:0];
    q_den_reg      <= den_scaled[15:0];
  end

  wire saturate = {q_num_reg, 1'b0} >= {1'b0, q_den_reg};
  localparam DIV_TAG_W = 1 + STEP_W + CTX_W + `IPR_PROF_BIN_W + PW + 3;
  wire div_valid;
  wire [8:0] div_quotient;
  wire [DIV_TAG_W-1:0] div_tag;

  ipr_div_pipe #(
      .WIDTH (`IPR_INTERP_W),
      .STAGES(9),
      .TAG_W (DIV_TAG_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(q_valid_reg),
      .in_num(saturate ? 16'd0 : q_num_reg),
      .in_den(saturate ? 16'd1 : q_den_reg),
      .in_tag({
        q_found_reg,
        q_step_reg,
        q_ctx_reg,
        q_bin_reg,
        q_power_reg,
        q_negative_reg,
        q_zero_reg,
        saturate
      }),
      .out_valid(div_valid),
      .out_quotient(div_quotient),
      .out_tag(div_tag)
  );

  // stage 13: quotient rounded half up
  wire t_saturate = div_tag[0];
  wire [9:0] rounded_sum = {1'b0, div_quotient} + 10'd1;
  localparam TAIL_W = DIV_TAG_W - 1;
  reg u_valid_reg;
  reg [TAIL_W-1:0] u_tag_reg;
  reg [`IPR_OFFSET_W-1:0] u_index_reg;

  always @(posedge clk) begin
    u_valid_reg <= div_valid && rst_n;
    u_tag_reg   <= div_tag[DIV_TAG_W-1:1];
    u_index_reg <= t_saturate ? 8'd128 : rounded_sum[8:1];
  end

  // stage 14: bias table
  wire [`IPR_OFFSET_W-1:0] bias_value;

  ipr_det_bias_rom u_bias (
      .lcode(lcode_reg),
      .index(u_index_reg),
      .value(bias_value)
  );

  reg v_valid_reg;
  reg [TAIL_W-1:0] v_tag_reg;
  reg [`IPR_OFFSET_W-1:0] v_bias_reg;

  always @(posedge clk) begin
    v_valid_reg <= u_valid_reg && rst_n;
    v_tag_reg   <= u_tag_reg;
    v_bias_reg  <= bias_value;
  end

  // stage 15: signed offset and refined position
  wire t_zero = v_tag_reg[0];
  wire t_negative = v_tag_reg[1];
  wire [PW-1:0] t_power = v_tag_reg[2+:PW];
  wire [`IPR_PROF_BIN_W-1:0] t_bin = v_tag_reg[2+PW+:11];
  wire [CTX_W-1:0] t_ctx = v_tag_reg[13+PW+:CTX_W];
  wire [STEP_W-1:0] t_step = v_tag_reg[TAIL_W-2-:STEP_W];
  wire t_found = v_tag_reg[TAIL_W-1];
  wire [21:0] offset = t_zero ? 22'd0 : t_negative ? -{14'd0, v_bias_reg} : {14'd0, v_bias_reg};
  reg b_valid_reg;
  reg b_found_reg;
  reg [STEP_W-1:0] b_step_reg;
  reg [CTX_W-1:0] b_ctx_reg;
  reg [`IPR_PROF_BIN_W-1:0] b_bin_reg;
  reg [PW-1:0] b_power_reg;
  reg [21:0] b_x256_reg;

  always @(posedge clk) begin
    b_valid_reg <= v_valid_reg && rst_n;
    b_found_reg <= t_found;
    b_step_reg  <= t_step;
    b_ctx_reg   <= t_ctx;
    b_bin_reg   <= t_bin;
    b_power_reg <= t_power;
    b_x256_reg  <= {3'd0, t_bin, 8'd0} + offset;
  end

  // stages 16 to 18: position in the window and the move to the next or previous window. The
  // bin before the first bin is place -1, also when it is bin M - 1.
  wire [`IPR_PROF_BIN_W-1:0] b_start = b_ctx_reg[C_START+:BW];
  wire [`IPR_T256_W-1:0] b_pos = b_ctx_reg[C_POS+:TW];
  reg r_valid_reg;
  reg r_found_reg;
  reg [1:0] r_step_reg;
  reg [CTX_W-1:0] r_ctx_reg;
  reg [`IPR_PROF_BIN_W-1:0] r_bin_reg;
  reg [PW-1:0] r_power_reg;
  reg [21:0] r_rel_reg;
  reg [21:0] r_wrap_reg;
  reg [`IPR_POS256_W-1:0] r_pos_reg;
  wire [21:0] wrap_add = 22'd256 << log2n_reg;
  wire [21:0] unwrap_add = ~(wrap_add - 22'd1);

  always @(posedge clk) begin
    r_valid_reg  <= b_valid_reg && rst_n;
    r_found_reg  <= b_found_reg;
    r_step_reg   <= b_step_reg[2:1];
    r_ctx_reg    <= b_ctx_reg;
    r_bin_reg    <= b_bin_reg;
    r_power_reg  <= b_power_reg;
    r_rel_reg    <= b_x256_reg - {1'b0, b_pos};
    r_wrap_reg   <= b_step_reg[0] ? ((b_start == 11'd0) ? unwrap_add : 22'd0) :
        (b_bin_reg < b_start) ? wrap_add : 22'd0;
    r_pos_reg    <= b_x256_reg[`IPR_POS256_W-1:0];
  end

  wire [`IPR_T256_W-1:0] r_len = r_ctx_reg[C_LEN+:TW];
  reg e_valid_reg;
  reg e_found_reg;
  reg [1:0] e_step_reg;
  reg [22:0] e_after_edge_reg;
  reg [GW-1:0] e_before_edge_reg;
  reg [CTX_W-1:0] e_ctx_reg;
  reg [`IPR_PROF_BIN_W-1:0] e_bin_reg;
  reg [PW-1:0] e_power_reg;
  reg [21:0] e_rel_reg;
  reg [`IPR_T256_W-1:0] e_len_reg;
  reg [21:0] e_near_reg;
  reg [`IPR_POS256_W-1:0] e_pos_reg;

  always @(posedge clk) begin
    e_valid_reg       <= r_valid_reg && rst_n;
    e_found_reg       <= r_found_reg;
    e_step_reg        <= r_step_reg;
    e_ctx_reg         <= r_ctx_reg;
    e_bin_reg         <= r_bin_reg;
    e_power_reg       <= r_power_reg;
    e_rel_reg         <= r_rel_reg + r_wrap_reg;
    e_after_edge_reg  <= {1'b0, r_len, 1'b0} + {14'd0, r_ctx_reg[C_GAP_AFTER+:GW]};
    e_before_edge_reg <= r_ctx_reg[C_GAP_BEFORE+:GW];
    e_len_reg         <= r_len;
    e_near_reg        <= {1'b0, r_len} - {13'd0, edge_reg};
    e_pos_reg         <= r_pos_reg;
  end

  wire e_wide = e_ctx_reg[C_WIDE];
  wire [`IPR_WIN_W-1:0] e_target = e_ctx_reg[C_TARGET+:`IPR_WIN_W];
  wire e_target_valid = e_ctx_reg[C_TARGET_VALID];
  wire [`IPR_WIN_W-1:0] e_previous = e_ctx_reg[C_PREVIOUS+:`IPR_WIN_W];
  wire [`IPR_T256_W-1:0] e_previous_len = e_ctx_reg[C_PREVIOUS_LEN+:TW];
  wire e_previous_valid = e_ctx_reg[C_PREVIOUS_VALID];
  wire [`IPR_WIN_W-1:0] e_id = e_ctx_reg[C_ID+:`IPR_WIN_W];

  // one bin between two windows is kept on the side of the nearer edge
  wire [23:0] e_twice = {e_rel_reg[21], e_rel_reg, 1'b0};
  wire [23:0] e_after_side = e_twice - {1'b0, e_after_edge_reg};
  wire [23:0] e_before_side = e_twice + {15'd0, e_before_edge_reg};
  wire e_kept = e_step_reg[0] ? e_after_side[23] : !e_before_side[23];

  // forward within E256 of the end, back when more than E256 before the start
  wire [21:0] e_moved = e_rel_reg - {1'b0, e_len_reg};
  wire [21:0] e_reach = e_rel_reg - e_near_reg;
  wire [21:0] e_early = e_rel_reg + {13'd0, edge_reg};
  wire [21:0] e_returned = e_rel_reg + {1'b0, e_previous_len};
  wire e_move = !e_wide && e_target_valid && !e_reach[21];
  wire e_back = !e_wide && e_previous_valid && e_early[21];
  wire [21:0] e_delay = e_move ? e_moved : e_back ? e_returned : e_rel_reg;
  reg o_valid_reg;
  reg o_found_reg;
  reg [PW-1:0] o_power_reg;
  reg [`IPR_PROF_BIN_W-1:0] o_bin_reg;
  reg [`IPR_WIN_W-1:0] o_finder_reg;
  reg [`IPR_WIN_W-1:0] o_holder_reg;
  reg [`IPR_T256_W-1:0] o_t256_reg;
  reg [`IPR_POS256_W-1:0] o_pos_reg;

  always @(posedge clk) begin
    o_valid_reg  <= e_valid_reg && rst_n;
    o_found_reg  <= e_found_reg && (!e_step_reg[1] || e_kept);
    o_power_reg  <= e_power_reg;
    o_bin_reg    <= e_bin_reg;
    o_finder_reg <= e_id;
    o_holder_reg <= e_move ? e_target : e_back ? e_previous : e_id;
    o_t256_reg   <= e_delay[21] ? 21'd0 : e_delay[20:0];
    o_pos_reg    <= e_pos_reg;
  end

  // the bias table, the wrap and the edge tolerance of tokens in flight come from the held mode
  assign ready = !running_reg && ((in_flight_reg == 6'd0) ||
      (lcode == lcode_reg && log2n == log2n_reg && dec == dec_reg && fft_log2 == fft_log2_reg));
  assign release_set = release_reg[RELEASE_DELAY-1];
  assign peak_valid = o_valid_reg;
  assign peak_last = flag_reg[FLAG_DEPTH][1];
  assign peak_found = o_found_reg && !flag_reg[FLAG_DEPTH][0];
  assign peak_power = o_power_reg;
  assign peak_bin = o_bin_reg;
  assign peak_finder = o_finder_reg;
  assign peak_holder = o_holder_reg;
  assign peak_t256 = o_t256_reg;
  assign peak_pos = o_pos_reg;

  wire unused_ok = &{1'b0, list_shifted[10:2], best_shifted[10:2], num_scaled[PW+2:16],
      den_scaled[PW+2:16], rounded_sum[9], rounded_sum[0], b_ctx_reg, r_ctx_reg, e_ctx_reg,
      e_reach[20:0], e_early[20:0], e_after_side[22:0], e_before_side[22:0], s2_cand,
      x_cand_reg[CAND_W-3-:BW]};

endmodule
