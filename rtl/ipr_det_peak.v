`include "ipr_defs.vh"

module ipr_det_peak (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   peak_valid,
    input  wire                                   peak_last,
    input  wire                                   peak_found,
    input  wire [                `IPR_PROF_W-1:0] peak_power,
    input  wire [            `IPR_PROF_BIN_W-1:0] peak_bin,
    input  wire [                 `IPR_WIN_W-1:0] peak_finder,
    input  wire [                 `IPR_WIN_W-1:0] peak_holder,
    input  wire [                `IPR_T256_W-1:0] peak_t256,
    input  wire [              `IPR_POS256_W-1:0] peak_pos,
    output wire                                   collected,
    input  wire                                   start,
    input  wire                                   parity,
    input  wire [                 `IPR_WIN_W-1:0] count,
    input  wire [               `IPR_LCODE_W-1:0] lcode,
    input  wire [            `IPR_FFT_LOG2_W-1:0] log2n,
    input  wire [               `IPR_LEVEL_W-1:0] beta_level,
    input  wire                                   skirt,
    input  wire [           `IPR_ROOT_SLOT_W-1:0] root,
    input  wire [                 `IPR_EXP_W-1:0] exp,
    input  wire [                 `IPR_K_MAX-1:0] canc_hit,
    input  wire [`IPR_K_MAX*`IPR_ROOT_SLOT_W-1:0] canc_root,
    input  wire [ `IPR_K_MAX*`IPR_PROF_BIN_W-1:0] canc_bin,
    input  wire [     `IPR_K_MAX*`IPR_PROF_W-1:0] canc_power,
    input  wire [      `IPR_K_MAX*`IPR_EXP_W-1:0] canc_exp,
    output wire                                   ready,
    output wire                                   done,
    input  wire                                   best_rd_en,
    input  wire                                   best_rd_parity,
    input  wire [           `IPR_PRE_INDEX_W-1:0] best_rd_index,
    output wire                                   best_rd_detect,
    output wire [                `IPR_PROF_W-1:0] best_rd_power,
    output wire [                `IPR_T256_W-1:0] best_rd_t256,
    output wire                                   best_rd_main,
    output wire [            `IPR_PROF_BIN_W-1:0] best_rd_bin,
    output wire [              `IPR_POS256_W-1:0] best_rd_pos
);

  localparam PW = `IPR_PROF_W;
  localparam REC_W = PW + `IPR_PROF_BIN_W + 2 * `IPR_WIN_W + `IPR_T256_W;
  localparam BEST_W = PW + `IPR_WIN_W + `IPR_T256_W;
  localparam NSET = 4;
  localparam NPRE = 64;
  localparam NC = `IPR_K_MAX;
  localparam EW = `IPR_EXP_W;
  localparam BW = `IPR_PROF_BIN_W;
  localparam XW = `IPR_POS256_W;
  // The window stage of a profile writes its tokens while the mask of the
  // profile two back reads its own, so tokens and masking sets have three banks.
  // The sets are declared four deep so that no two-bit index passes the end,
  // and the fourth is never selected.
  localparam NBANK = 3;
  localparam NSLOT = 4;
  // token flags: bank, parity, last, empty, found, valid
  localparam TOKEN_W = 7;
  localparam TOKEN_DEPTH = 9;
  localparam T_VALID = 0;
  localparam T_FOUND = 1;
  localparam T_EMPTY = 2;
  localparam T_LAST = 3;
  localparam T_PARITY = 4;
  localparam T_BANK = 5;

  integer slot;
  integer depth;

  // collector: masking set of each profile by bank, and every window's token
  reg fresh_reg;
  reg [`IPR_WIN_W-1:0] written_reg;
  reg [1:0] store_bank_reg;
  reg [2:0] top_count_reg[0:NSLOT-1];
  reg [PW-1:0] top_power_reg[0:NSLOT-1][0:NSET-1];
  reg [`IPR_PROF_BIN_W-1:0] top_bin_reg[0:NSLOT-1][0:NSET-1];
  reg [`IPR_WIN_W-1:0] top_finder_reg[0:NSLOT-1][0:NSET-1];
  reg collected_reg;
  reg [NSET-1:0] beats;

  wire keep = peak_valid && peak_found;
  wire [`IPR_WIN_W-1:0] token_index = fresh_reg ? 8'd0 : written_reg;
  wire [2:0] keep_top = fresh_reg ? 3'd0 : top_count_reg[store_bank_reg];

  always @(*) begin
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      beats[slot] = (slot >= keep_top) || (peak_power > top_power_reg[store_bank_reg][slot]) ||
          (peak_power == top_power_reg[store_bank_reg][slot] &&
           peak_finder < top_finder_reg[store_bank_reg][slot]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= 1'b1;
      collected_reg  <= 1'b0;
      written_reg    <= 8'd0;
      store_bank_reg <= 2'd0;
      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        top_count_reg[slot] <= 3'd0;
      end
    end else begin
      collected_reg <= peak_valid && peak_last;
      if (peak_valid) begin
        fresh_reg <= peak_last;
        written_reg <= token_index + 8'd1;
        top_count_reg[store_bank_reg] <= keep_top + {2'd0, keep && keep_top != NSET};
        if (peak_last) begin
          store_bank_reg <= (store_bank_reg == NBANK - 1) ? 2'd0 : store_bank_reg + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (keep) begin
      for (slot = 0; slot < NSET; slot = slot + 1) begin
        if (beats[slot] && (slot == 0 || !beats[slot-1])) begin
          top_power_reg[store_bank_reg][slot]  <= peak_power;
          top_bin_reg[store_bank_reg][slot]    <= peak_bin;
          top_finder_reg[store_bank_reg][slot] <= peak_finder;
        end else if (beats[slot]) begin
          top_power_reg[store_bank_reg][slot]  <= top_power_reg[store_bank_reg][slot-1];
          top_bin_reg[store_bank_reg][slot]    <= top_bin_reg[store_bank_reg][slot-1];
          top_finder_reg[store_bank_reg][slot] <= top_finder_reg[store_bank_reg][slot-1];
        end
      end
    end
  end

  // the tokens of all windows wait here for the mask, found or not, and the
  // mask reads every one of them. The mask then takes one cycle a window
  // whatever the data, and the threshold is applied on the way out.
  wire [XW+REC_W:0] stored_word;
  wire [REC_W-1:0] stored = stored_word[REC_W-1:0];
  wire stored_found = stored_word[REC_W];
  wire [XW-1:0] stored_pos = stored_word[REC_W+1+:XW];
  reg running_reg;
  reg [`IPR_WIN_W-1:0] read_reg;
  reg [`IPR_WIN_W-1:0] total_reg;
  reg parity_reg;
  reg [1:0] mask_bank_reg;
  reg [`IPR_LCODE_W-1:0] lcode_reg;
  reg [`IPR_FFT_LOG2_W-1:0] log2n_reg;
  reg [`IPR_LEVEL_W-1:0] beta_reg;
  reg [TOKEN_W-1:0] token_reg[0:TOKEN_DEPTH-1];
  reg [`IPR_SEQ_LEN_W-1:0] length_reg;

  wire take = start && !running_reg;
  wire mask_issue = running_reg;
  wire issue_last = (read_reg == total_reg - 8'd1) || (total_reg == 8'd0);
  reg pipe_busy;

  always @(*) begin
    pipe_busy = 1'b0;
    for (depth = 0; depth < TOKEN_DEPTH; depth = depth + 1) begin
      pipe_busy = pipe_busy | token_reg[depth][T_VALID];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg   <= 1'b0;
      read_reg      <= 8'd0;
      mask_bank_reg <= 2'd0;
    end else if (take) begin
      running_reg <= 1'b1;
      read_reg    <= 8'd0;
    end else if (running_reg) begin
      read_reg <= read_reg + 8'd1;
      if (issue_last) begin
        running_reg   <= 1'b0;
        mask_bank_reg <= (mask_bank_reg == NBANK - 1) ? 2'd0 : mask_bank_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      total_reg  <= count;
      parity_reg <= parity;
      lcode_reg  <= lcode;
      log2n_reg  <= log2n;
      beta_reg   <= beta_level;
    end
  end

  // cancelled peaks of the profile, brought to its exponent a cycle after
  // take and kept by token bank, because the tokens of the previous profile
  // are still in the mask stages when the next profile is taken
  reg canc_load_reg;
  reg [1:0] canc_bank_reg;
  reg [NC-1:0] canc_take_reg;
  reg [BW-1:0] canc_take_bin_reg[0:NC-1];
  reg [PW-1:0] canc_raw_reg[0:NC-1];
  reg [EW:0] canc_shift_reg[0:NC-1];
  reg [NC-1:0] canc_valid_reg[0:NSLOT-1];
  reg [BW-1:0] canc_bin_reg[0:NSLOT-1][0:NC-1];
  reg [PW-1:0] canc_level_reg[0:NSLOT-1][0:NC-1];
  reg [PW+31:0] canc_up[0:NC-1];
  reg [EW:0] canc_down[0:NC-1];
  reg [PW-1:0] canc_level[0:NC-1];

  always @(*) begin
    for (slot = 0; slot < NC; slot = slot + 1) begin
      canc_up[slot]   = {32'd0, canc_raw_reg[slot]} << canc_shift_reg[slot][4:0];
      canc_down[slot] = -canc_shift_reg[slot];
      if (!canc_shift_reg[slot][EW]) begin
        canc_level[slot] = (canc_raw_reg[slot] != {PW{1'b0}} &&
            (canc_shift_reg[slot] >= 9'd32 || canc_up[slot][PW+31:PW] != 32'd0)) ?
            {PW{1'b1}} : canc_up[slot][PW-1:0];
      end else begin
        canc_level[slot] = (canc_down[slot] >= 9'd32) ? {PW{1'b0}} :
            canc_raw_reg[slot] >> canc_down[slot][4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      canc_load_reg <= 1'b0;
      for (depth = 0; depth < NSLOT; depth = depth + 1) begin
        canc_valid_reg[depth] <= {NC{1'b0}};
      end
    end else begin
      canc_load_reg <= take;
      if (canc_load_reg) begin
        canc_valid_reg[canc_bank_reg] <= canc_take_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      canc_bank_reg <= mask_bank_reg;
    end
    for (slot = 0; slot < NC; slot = slot + 1) begin
      if (take) begin
        canc_take_reg[slot] <= skirt && canc_hit[slot] &&
            (canc_root[slot*`IPR_ROOT_SLOT_W+:`IPR_ROOT_SLOT_W] == root);
        canc_take_bin_reg[slot] <= canc_bin[slot*BW+:BW];
        canc_raw_reg[slot] <= canc_power[slot*PW+:PW];
        canc_shift_reg[slot] <= {canc_exp[slot*EW+EW-1], canc_exp[slot*EW+:EW]} - {exp[EW-1], exp};
      end
      if (canc_load_reg) begin
        canc_bin_reg[canc_bank_reg][slot]   <= canc_take_bin_reg[slot];
        canc_level_reg[canc_bank_reg][slot] <= canc_level[slot];
      end
    end
  end

  always @(*) begin
    case (lcode_reg)
      `IPR_L_139: length_reg = 11'd139;
      `IPR_L_571: length_reg = 11'd571;
      `IPR_L_839: length_reg = 11'd839;
      default:    length_reg = 11'd1151;
    endcase
  end

  // the window stage writes one bank while the mask reads another
  wire [XW+REC_W:0] token_rd_data[0:NBANK-1];
  reg [1:0] token_bank_reg;

  always @(posedge clk) begin
    if (mask_issue) begin
      token_bank_reg <= mask_bank_reg;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_tokens
      wire token_write = peak_valid && (store_bank_reg == bank);
      wire token_read = mask_issue && (mask_bank_reg == bank);

      ipr_ram_sp #(
          .DEPTH(256),
          .WIDTH(XW + REC_W + 1),
          .SHAPE("256x128")
      ) u_tokens (
          .clk(clk),
          .en(token_write || token_read),
          .we(token_write),
          .addr(token_write ? token_index : read_reg),
          .wdata({peak_pos, peak_found, peak_power, peak_bin, peak_finder, peak_holder, peak_t256}),
          .rdata(token_rd_data[bank])
      );
    end
  endgenerate

  assign stored_word = (token_bank_reg == 2'd2) ? token_rd_data[2] :
      (token_bank_reg == 2'd1) ? token_rd_data[1] : token_rd_data[0];

  wire [PW-1:0] m_power = stored[REC_W-1-:PW];
  wire [`IPR_PROF_BIN_W-1:0] m_bin = stored[REC_W-PW-1-:11];
  wire [`IPR_WIN_W-1:0] m_finder = stored[REC_W-PW-12-:8];
  wire [TOKEN_W-1:0] token_issue = {
    mask_bank_reg, parity_reg, issue_last, total_reg == 8'd0, 1'b0, mask_issue
  };
  wire m_found = stored_found && ({8'd0, m_power} > beta_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (depth = 0; depth < TOKEN_DEPTH; depth = depth + 1) begin
        token_reg[depth] <= {TOKEN_W{1'b0}};
      end
    end else begin
      token_reg[0] <= token_issue;
      token_reg[1] <= {token_reg[0][TOKEN_W-1:2], m_found, token_reg[0][T_VALID]};
      for (depth = 2; depth < TOKEN_DEPTH; depth = depth + 1) begin
        token_reg[depth] <= token_reg[depth-1];
      end
    end
  end

  wire [1:0] p1 = token_reg[0][T_BANK+:2];
  wire [1:0] p5 = token_reg[4][T_BANK+:2];

  // mask stage 1: distance and order against each member of the set
  reg [REC_W-1:0] m1_rec_reg;
  reg [11:0] m1_diff_reg[0:NSET-1];
  reg [NSET-1:0] m1_above_reg;
  wire [11:0] size = 12'd1 << log2n_reg;

  always @(posedge clk) begin
    m1_rec_reg <= stored;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m1_diff_reg[slot] <= (m_bin >= top_bin_reg[p1][slot]) ? {1'b0, m_bin - top_bin_reg[p1][slot]} :
          {1'b0, top_bin_reg[p1][slot] - m_bin};
      m1_above_reg[slot] <= (slot < top_count_reg[p1]) && ((top_power_reg[p1][slot] > m_power) ||
          (top_power_reg[p1][slot] == m_power && top_finder_reg[p1][slot] < m_finder));
    end
  end

  // stage 2: cyclic distance, stage 3: lag distance
  reg [REC_W-1:0] m2_rec_reg;
  reg [11:0] m2_dist_reg[0:NSET-1];
  reg [NSET-1:0] m2_above_reg;
  reg [REC_W-1:0] m3_rec_reg;
  reg [22:0] m3_lag_reg[0:NSET-1];
  reg [NSET-1:0] m3_above_reg;

  always @(posedge clk) begin
    m2_rec_reg   <= m1_rec_reg;
    m2_above_reg <= m1_above_reg;
    m3_rec_reg   <= m2_rec_reg;
    m3_above_reg <= m2_above_reg;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m2_dist_reg[slot] <= (size - m1_diff_reg[slot] < m1_diff_reg[slot]) ?
          size - m1_diff_reg[slot] : m1_diff_reg[slot];
      m3_lag_reg[slot] <= m2_dist_reg[slot] * length_reg;
    end
  end

  // stage 4: mask level from the table
  reg [REC_W-1:0] m4_rec_reg;
  reg [`IPR_MASK_LEVEL_W-1:0] m4_level_reg[0:NSET-1];
  reg [NSET-1:0] m4_above_reg;
  wire [`IPR_MASK_LEVEL_W-1:0] mask_value[0:NSET-1];
  reg [22:0] lag_distance[0:NSET-1];

  always @(*) begin
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      lag_distance[slot] = m3_lag_reg[slot] >> log2n_reg;
    end
  end

  genvar member;
  generate
    for (member = 0; member < NSET; member = member + 1) begin : g_mask
      ipr_det_mask_rom u_mask (
          .distance(lag_distance[member][10:0]),
          .value   (mask_value[member])
      );
    end
  endgenerate

  always @(posedge clk) begin
    m4_rec_reg   <= m3_rec_reg;
    m4_above_reg <= m3_above_reg;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m4_level_reg[slot] <= (lag_distance[slot][22:11] != 12'd0) ? 16'd0 : mask_value[slot];
    end
  end

  // stages 5 and 6: level of each member, split into two 16 by 16 products
  reg [REC_W-1:0] m5_rec_reg;
  reg [31:0] m5_low_reg[0:NSET-1];
  reg [31:0] m5_high_reg[0:NSET-1];
  reg [NSET-1:0] m5_above_reg;
  reg [REC_W-1:0] m6_rec_reg;
  reg [32:0] m6_limit_reg[0:NSET-1];
  reg [NSET-1:0] m6_above_reg;

  always @(posedge clk) begin
    m5_rec_reg   <= m4_rec_reg;
    m5_above_reg <= m4_above_reg;
    m6_rec_reg   <= m5_rec_reg;
    m6_above_reg <= m5_above_reg;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m5_low_reg[slot]   <= top_power_reg[p5][slot][15:0] * m4_level_reg[slot];
      m5_high_reg[slot]  <= top_power_reg[p5][slot][31:16] * m4_level_reg[slot];
      m6_limit_reg[slot] <= {1'b0, m5_high_reg[slot]} + {17'd0, m5_low_reg[slot][31:16]};
    end
  end

  // skirt of the cancelled peaks, stage for stage beside the members
  reg [11:0] c1_diff_reg[0:NC-1];
  reg [NC-1:0] c1_valid_reg;
  reg [11:0] c2_dist_reg[0:NC-1];
  reg [NC-1:0] c2_valid_reg;
  reg [22:0] c3_lag_reg[0:NC-1];
  reg [NC-1:0] c3_valid_reg;
  reg [`IPR_MASK_LEVEL_W-1:0] c4_level_reg[0:NC-1];
  reg [NC-1:0] c4_zero_reg;
  reg [NC-1:0] c4_valid_reg;
  reg [31:0] c5_low_reg[0:NC-1];
  reg [31:0] c5_high_reg[0:NC-1];
  reg [NC-1:0] c5_zero_reg;
  reg [NC-1:0] c5_valid_reg;
  reg [32:0] c6_limit_reg[0:NC-1];
  reg [NC-1:0] c6_zero_reg;
  reg [NC-1:0] c6_valid_reg;
  reg [22:0] skirt_distance[0:NC-1];
  wire [`IPR_MASK_LEVEL_W-1:0] skirt_value[0:NC-1];
  reg [XW-1:0] pos_reg[1:8];

  always @(*) begin
    for (slot = 0; slot < NC; slot = slot + 1) begin
      skirt_distance[slot] = c3_lag_reg[slot] >> log2n_reg;
    end
  end

  generate
    for (member = 0; member < NC; member = member + 1) begin : g_skirt
      ipr_det_mask_rom u_skirt (
          .distance(skirt_distance[member][10:0]),
          .value   (skirt_value[member])
      );
    end
  endgenerate

  always @(posedge clk) begin
    pos_reg[1] <= stored_pos;
    for (depth = 2; depth <= 8; depth = depth + 1) begin
      pos_reg[depth] <= pos_reg[depth-1];
    end
    c1_valid_reg <= canc_valid_reg[p1];
    c2_valid_reg <= c1_valid_reg;
    c3_valid_reg <= c2_valid_reg;
    c4_valid_reg <= c3_valid_reg;
    c5_valid_reg <= c4_valid_reg;
    c6_valid_reg <= c5_valid_reg;
    c5_zero_reg  <= c4_zero_reg;
    c6_zero_reg  <= c5_zero_reg;
    for (slot = 0; slot < NC; slot = slot + 1) begin
      c1_diff_reg[slot] <= (m_bin >= canc_bin_reg[p1][slot]) ?
          {1'b0, m_bin - canc_bin_reg[p1][slot]} : {1'b0, canc_bin_reg[p1][slot] - m_bin};
      c2_dist_reg[slot] <= (size - c1_diff_reg[slot] < c1_diff_reg[slot]) ?
          size - c1_diff_reg[slot] : c1_diff_reg[slot];
      c3_lag_reg[slot] <= c2_dist_reg[slot] * length_reg;
      c4_level_reg[slot] <= (skirt_distance[slot][22:11] != 12'd0) ? 16'd0 : skirt_value[slot];
      c4_zero_reg[slot] <= (skirt_distance[slot] == 23'd0);
      c5_low_reg[slot] <= canc_level_reg[p5][slot][15:0] * c4_level_reg[slot];
      c5_high_reg[slot] <= canc_level_reg[p5][slot][31:16] * c4_level_reg[slot];
      c6_limit_reg[slot] <= {1'b0, c5_high_reg[slot]} + {17'd0, c5_low_reg[slot][31:16]};
    end
  end

  // stage 7: leakage decision
  reg [NSET-1:0] masked;
  reg [  NC-1:0] skirted;
  always @(*) begin
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      masked[slot] = m6_above_reg[slot] && ({1'b0, m6_rec_reg[REC_W-1-:PW]} < m6_limit_reg[slot]);
    end
    for (slot = 0; slot < NC; slot = slot + 1) begin
      skirted[slot] = c6_valid_reg[slot] &&
          (c6_zero_reg[slot] || ({1'b0, m6_rec_reg[REC_W-1-:PW]} < c6_limit_reg[slot]));
    end
  end

  reg k_valid_reg;
  reg [REC_W-1:0] k_rec_reg;
  always @(posedge clk) begin
    k_valid_reg <= token_reg[6][T_VALID] && token_reg[6][T_FOUND] && !token_reg[6][T_EMPTY] &&
        (masked == {NSET{1'b0}}) && (skirted == {NC{1'b0}}) && rst_n;
    k_rec_reg <= m6_rec_reg;
  end

  // strongest kept peak of every preamble, one store per parity
  wire [PW-1:0] k_power = k_rec_reg[REC_W-1-:PW];
  wire [`IPR_WIN_W-1:0] k_finder = k_rec_reg[REC_W-PW-12-:8];
  wire [`IPR_WIN_W-1:0] k_holder = k_rec_reg[21+:8];
  wire [`IPR_PRE_INDEX_W-1:0] k_pre = k_holder[7:2];
  wire k_parity = token_reg[7][T_PARITY];
  reg [NPRE-1:0] best_valid_reg[0:1];
  wire [BEST_W-1:0] best_data[0:1];

  // the current best is read a cycle ahead of the compare
  reg w_valid_reg;
  reg [REC_W-1:0] w_rec_reg;
  reg w_had_reg;
  wire w_parity = token_reg[8][T_PARITY];
  wire [PW-1:0] w_power_read = best_data[w_parity][BEST_W-1-:PW];
  wire [`IPR_WIN_W-1:0] w_finder_read = best_data[w_parity][21+:8];

  always @(posedge clk) begin
    w_valid_reg <= k_valid_reg && rst_n;
    w_rec_reg   <= k_rec_reg;
    w_had_reg   <= best_valid_reg[k_parity][k_pre];
  end

  // a win in the previous cycle for the same preamble is not in the read yet
  reg last_win_reg;
  reg last_parity_reg;
  reg [`IPR_PRE_INDEX_W-1:0] last_pre_reg;
  reg [PW-1:0] last_power_reg;
  reg [`IPR_WIN_W-1:0] last_finder_reg;
  wire [PW-1:0] w_power = w_rec_reg[REC_W-1-:PW];
  wire [`IPR_WIN_W-1:0] w_finder = w_rec_reg[REC_W-PW-12-:8];
  wire [`IPR_WIN_W-1:0] w_holder = w_rec_reg[21+:8];
  wire [`IPR_T256_W-1:0] w_t256 = w_rec_reg[20:0];
  wire [`IPR_PRE_INDEX_W-1:0] w_pre = w_holder[7:2];
  wire forward = last_win_reg && (last_pre_reg == w_pre) && (last_parity_reg == w_parity);
  wire held = forward || w_had_reg;
  wire [PW-1:0] held_power = forward ? last_power_reg : w_power_read;
  wire [`IPR_WIN_W-1:0] held_finder = forward ? last_finder_reg : w_finder_read;
  wire w_wins = w_valid_reg && (!held || (w_power > held_power) ||
      (w_power == held_power && w_finder < held_finder));

  always @(posedge clk) begin
    if (!rst_n) begin
      best_valid_reg[0] <= {NPRE{1'b0}};
      best_valid_reg[1] <= {NPRE{1'b0}};
      last_win_reg      <= 1'b0;
    end else begin
      last_win_reg <= w_wins;
      if (take) begin
        best_valid_reg[parity] <= {NPRE{1'b0}};
      end
      if (w_wins) begin
        best_valid_reg[w_parity][w_pre] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    last_parity_reg <= w_parity;
    last_pre_reg    <= w_pre;
    last_power_reg  <= w_power;
    last_finder_reg <= w_finder;
  end

  // the result pass reads the other parity while a mask is running. The main
  // window flag, bin and position are kept apart because the mask never reads them.
  reg best_detect_reg;
  wire [BW+XW:0] place_data[0:1];
  wire [BW-1:0] w_bin = w_rec_reg[REC_W-PW-1-:BW];

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_place
      ipr_ram_dp #(
          .DEPTH(NPRE),
          .WIDTH(BW + XW + 1)
      ) u_place (
          .clk    (clk),
          .wr_en  (w_wins && (w_parity == bank)),
          .wr_addr(w_pre),
          .wr_data({w_holder[1:0] == 2'd0, w_bin, pos_reg[8]}),
          .rd_en  (best_rd_en && best_rd_parity == bank),
          .rd_addr(best_rd_index),
          .rd_data(place_data[bank])
      );
    end
  endgenerate

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_best
      wire mask_read = k_valid_reg && (k_parity == bank);

      ipr_ram_dp #(
          .DEPTH(NPRE),
          .WIDTH(BEST_W)
      ) u_best (
          .clk    (clk),
          .wr_en  (w_wins && (w_parity == bank)),
          .wr_addr(w_pre),
          .wr_data({w_power, w_finder, w_t256}),
          .rd_en  (mask_read || (best_rd_en && best_rd_parity == bank)),
          .rd_addr(mask_read ? k_pre : best_rd_index),
          .rd_data(best_data[bank])
      );
    end
  endgenerate

  reg best_rd_parity_reg;
  always @(posedge clk) begin
    if (best_rd_en) begin
      best_rd_parity_reg <= best_rd_parity;
      best_detect_reg    <= best_valid_reg[best_rd_parity][best_rd_index];
    end
  end

  assign collected = collected_reg;
  assign ready = !running_reg && (!pipe_busy || (lcode == lcode_reg && log2n == log2n_reg));
  assign done = token_reg[8][T_VALID] && token_reg[8][T_LAST];
  assign best_rd_detect = best_detect_reg;
  assign best_rd_power = best_data[best_rd_parity_reg][BEST_W-1-:PW];
  assign best_rd_t256 = best_data[best_rd_parity_reg][20:0];
  assign best_rd_main = place_data[best_rd_parity_reg][BW+XW];
  assign best_rd_bin = place_data[best_rd_parity_reg][XW+:BW];
  assign best_rd_pos = place_data[best_rd_parity_reg][XW-1:0];

  wire unused_ok = &{1'b0, w_rec_reg, k_holder[1:0], k_power, k_finder,
                     m1_rec_reg[0], stored[REC_W-PW-20:0]};

endmodule
