`include "ipr_defs.vh"

module ipr_det_emit (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        open_valid,
    input  wire [                 2:0] open_seq,
    input  wire                        open_first,
    input  wire                        open_end,
    input  wire                        open_last,
    input  wire [      `IPR_TAG_W-1:0] open_tag,
    input  wire [       `IPR_FO_W-1:0] open_fo,
    input  wire [     `IPR_NPRE_W-1:0] open_npre,
    input  wire [      `IPR_EXP_W-1:0] open_exp,
    input  wire [        `IPR_K_W-1:0] open_k,
    input  wire                        open_pass,
    input  wire                        noise_valid,
    input  wire [                 2:0] noise_seq,
    input  wire                        noise_first,
    input  wire                        noise_end,
    input  wire [    `IPR_NOISE_W-1:0] noise_value,
    input  wire [      `IPR_EXP_W-1:0] noise_exp,
    input  wire                        res_valid,
    input  wire                        res_last,
    input  wire                        res_write,
    input  wire [                 2:0] res_seq,
    input  wire                        res_end,
    input  wire [`IPR_PRE_INDEX_W-1:0] res_index,
    input  wire                        res_detect,
    input  wire [    `IPR_DELAY_W-1:0] res_delay,
    input  wire [    `IPR_POWER_W-1:0] res_power,
    input  wire [      `IPR_EXP_W-1:0] res_exp,
    input  wire                        res_cand,
    input  wire [`IPR_ROOT_SLOT_W-1:0] res_root,
    input  wire [ `IPR_PROF_BIN_W-1:0] res_bin,
    input  wire [   `IPR_POS256_W-1:0] res_pos,
    output wire [                 2:0] emit_seq,
    output wire                        dr_valid,
    output wire [      `IPR_TAG_W-1:0] dr_tag,
    output wire [       `IPR_FO_W-1:0] dr_fo,
    output wire [`IPR_PRE_INDEX_W-1:0] dr_pre,
    output wire                        dr_detect,
    output wire [    `IPR_DELAY_W-1:0] dr_delay,
    output wire [    `IPR_POWER_W-1:0] dr_power,
    output wire [        `IPR_K_W-1:0] dr_k,
    output wire                        dr_pass,
    output wire                        dr_cand,
    output wire [`IPR_ROOT_SLOT_W-1:0] dr_root,
    output wire [ `IPR_PROF_BIN_W-1:0] dr_bin,
    output wire [   `IPR_POS256_W-1:0] dr_pos,
    output wire [     `IPR_PROF_W-1:0] dr_raw_power,
    output wire [      `IPR_EXP_W-1:0] dr_raw_exp,
    output wire                        dr_fo_valid,
    output wire [      `IPR_TAG_W-1:0] dr_fo_tag,
    output wire [       `IPR_FO_W-1:0] dr_fo_index,
    output wire [    `IPR_POWER_W-1:0] dr_noise,
    output wire [      `IPR_EXP_W-1:0] dr_exp,
    output wire [        `IPR_K_W-1:0] dr_fo_k,
    output wire                        dr_fo_pass,
    output wire                        dr_occ_done,
    output wire [      `IPR_TAG_W-1:0] dr_occ_tag
);

  localparam TW = `IPR_TAG_W;
  localparam EW = `IPR_EXP_W;
  localparam PW = `IPR_PROF_W;
  localparam DW = `IPR_DELAY_W;
  localparam NPRE = 64;
  localparam NRING = 8;
  localparam STORE_W = DW + PW + EW;
  localparam RW = `IPR_ROOT_SLOT_W;
  localparam BW = `IPR_PROF_BIN_W;
  localparam XW = `IPR_POS256_W;
  localparam SIDE_W = 1 + RW + BW + XW;

  // frequency occasions in flight: the exponent is final once the last profile is accepted
  reg [NRING-1:0] open_reg;
  reg [NRING-1:0] exp_final_reg;
  reg [NRING-1:0] noise_ready_reg;
  reg [NRING-1:0] occ_last_reg;
  reg [TW-1:0] tag_reg[0:NRING-1];
  reg [`IPR_FO_W-1:0] fo_reg[0:NRING-1];
  reg [`IPR_NPRE_W-1:0] npre_reg[0:NRING-1];
  reg [EW-1:0] exp_reg[0:NRING-1];
  reg [`IPR_K_W-1:0] k_reg[0:NRING-1];
  reg pass_reg[0:NRING-1];
  reg [`IPR_NOISE_W-1:0] noise_reg[0:NRING-1];
  reg [`IPR_NPRE_W-1:0] bound_reg[0:NRING-1];
  reg [NPRE-1:0] written_reg[0:1];
  reg [NPRE-1:0] detected_reg[0:1];

  reg [2:0] seq_reg;
  reg [`IPR_NPRE_W-1:0] ptr_reg;
  reg line_reg;
  reg fo_valid_reg;
  reg occ_done_reg;
  reg o1_valid_reg;
  reg o2_valid_reg;
  wire fo_division_done;
  wire [`IPR_NOISE_W-1:0] fo_quotient;
  reg [2:0] division_seq_reg;

  wire [EW-1:0] max_exp = ($signed(
      open_exp
  ) > $signed(
      exp_reg[open_seq]
  )) ? open_exp : exp_reg[open_seq];
  wire current_open = open_reg[seq_reg];
  wire emit_issue = current_open && exp_final_reg[seq_reg] && !line_reg &&
      (ptr_reg != npre_reg[seq_reg]) && (ptr_reg < bound_reg[seq_reg]);
  wire line_issue = current_open && !line_reg && (ptr_reg == npre_reg[seq_reg]) &&
      noise_ready_reg[seq_reg] && !o1_valid_reg;
  wire finish = (line_issue && !occ_last_reg[seq_reg]) || line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= {NRING{1'b0}};
      exp_final_reg   <= {NRING{1'b0}};
      noise_ready_reg <= {NRING{1'b0}};
      written_reg[0]  <= {NPRE{1'b0}};
      written_reg[1]  <= {NPRE{1'b0}};
      seq_reg         <= 3'd0;
      ptr_reg         <= 7'd0;
      line_reg        <= 1'b0;
      fo_valid_reg    <= 1'b0;
      occ_done_reg    <= 1'b0;
    end else begin
      fo_valid_reg <= line_issue;
      occ_done_reg <= line_reg;
      line_reg     <= line_issue && occ_last_reg[seq_reg];
      if (open_valid) begin
        open_reg[open_seq]      <= 1'b1;
        exp_final_reg[open_seq] <= open_end;
      end
      if (fo_division_done) begin
        noise_ready_reg[division_seq_reg] <= 1'b1;
      end
      if (res_valid && res_write) begin
        written_reg[res_seq[0]][res_index] <= 1'b1;
      end
      if (emit_issue) begin
        ptr_reg <= ptr_reg + 7'd1;
      end
      if (finish) begin
        open_reg[seq_reg]        <= 1'b0;
        noise_ready_reg[seq_reg] <= 1'b0;
        written_reg[seq_reg[0]]  <= {NPRE{1'b0}};
        seq_reg                  <= seq_reg + 3'd1;
        ptr_reg                  <= 7'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (open_valid) begin
      exp_reg[open_seq] <= open_first ? open_exp : max_exp;
      if (open_first) begin
        tag_reg[open_seq]   <= open_tag;
        fo_reg[open_seq]    <= open_fo;
        npre_reg[open_seq]  <= open_npre;
        k_reg[open_seq]     <= open_k;
        pass_reg[open_seq]  <= open_pass;
        bound_reg[open_seq] <= 7'd0;
      end
      occ_last_reg[open_seq] <= open_last;
    end
    if (res_valid && res_write) begin
      bound_reg[res_seq] <= {1'b0, res_index} + 7'd1;
      detected_reg[res_seq[0]][res_index] <= res_detect;
    end
    if (res_valid && res_last && res_end) begin
      bound_reg[res_seq] <= NPRE[6:0];
    end
    if (fo_division_done) begin
      noise_reg[division_seq_reg] <= fo_quotient;
    end
  end

  // running noise sum of the frequency occasion in profile order
  reg [2:0] acc_step_reg;
  reg acc_end_reg;
  reg [2:0] acc_seq_reg;
  reg [`IPR_FO_NOISE_SUM_W-1:0] fo_sum_reg;
  reg [EW-1:0] fo_exp_reg;
  reg [`IPR_NROOT_W-1:0] fo_count_reg;
  reg [`IPR_FO_NOISE_SUM_W-1:0] acc_old_reg;
  reg [`IPR_FO_NOISE_SUM_W-1:0] acc_new_reg;
  reg [19:0] acc_low_reg;
  wire [EW:0] exp_rise = {noise_exp[EW-1], noise_exp} - {fo_exp_reg[EW-1], fo_exp_reg};
  wire [EW:0] exp_fall = -exp_rise;
  wire rises = !exp_rise[EW] && (exp_rise != {(EW + 1) {1'b0}});
  wire division_start = acc_step_reg[2] && acc_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_step_reg <= 3'd0;
    end else begin
      acc_step_reg <= {acc_step_reg[1:0], noise_valid};
    end
  end

  always @(posedge clk) begin
    if (noise_valid) begin
      acc_end_reg <= noise_end;
      acc_seq_reg <= noise_seq;
      if (noise_first) begin
        acc_old_reg  <= 38'd0;
        acc_new_reg  <= {6'd0, noise_value};
        fo_count_reg <= 7'd1;
      end else if (rises) begin
        acc_old_reg  <= (exp_rise >= 9'd38) ? 38'd0 : fo_sum_reg >> exp_rise;
        acc_new_reg  <= {6'd0, noise_value};
        fo_count_reg <= fo_count_reg + 7'd1;
      end else begin
        acc_old_reg  <= fo_sum_reg;
        acc_new_reg  <= (exp_fall >= 9'd38) ? 38'd0 : {6'd0, noise_value} >> exp_fall;
        fo_count_reg <= fo_count_reg + 7'd1;
      end
      if (noise_first || rises) begin
        fo_exp_reg <= noise_exp;
      end
    end
    if (acc_step_reg[0]) begin
      acc_low_reg <= {1'b0, acc_old_reg[18:0]} + {1'b0, acc_new_reg[18:0]};
    end
    if (acc_step_reg[1]) begin
      fo_sum_reg <= {
        acc_old_reg[37:19] + acc_new_reg[37:19] + {18'd0, acc_low_reg[19]}, acc_low_reg[18:0]
      };
    end
    if (division_start) begin
      division_seq_reg <= acc_seq_reg;
    end
  end

  // occasion noise, by a divider of its own so that it overlaps the next profiles
  wire division_busy;

  ipr_div_iter #(
      .NUM_W(`IPR_FO_NOISE_SUM_W),
      .DEN_W(`IPR_NROOT_W),
      .QUO_W(`IPR_NOISE_W)
  ) u_fo_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (division_start),
      .numerator  (fo_sum_reg),
      .denominator(fo_count_reg),
      .busy       (division_busy),
      .done       (fo_division_done),
      .quotient   (fo_quotient)
  );

  // results of two frequency occasions, one bank each, aligned to their
  // exponent on the way out. A bank can be written and read in one clock,
  // and at 4,096 bits a bank it stays in registers, which allow both.
  wire [STORE_W-1:0] store_rd_data[0:1];
  wire [SIDE_W-1:0] side_rd_data[0:1];
  reg store_bank_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_store
      ipr_ram_dp #(
          .DEPTH(NPRE),
          .WIDTH(STORE_W)
      ) u_store (
          .clk    (clk),
          .wr_en  (res_valid && res_write && (res_seq[0] == bank)),
          .wr_addr(res_index),
          .wr_data({res_delay, res_power, res_exp}),
          .rd_en  (emit_issue && (seq_reg[0] == bank)),
          .rd_addr(ptr_reg[5:0]),
          .rd_data(store_rd_data[bank])
      );

      // what the selection needs beside the entry
      ipr_ram_dp #(
          .DEPTH(NPRE),
          .WIDTH(SIDE_W)
      ) u_side (
          .clk    (clk),
          .wr_en  (res_valid && res_write && (res_seq[0] == bank)),
          .wr_addr(res_index),
          .wr_data({res_cand, res_root, res_bin, res_pos}),
          .rd_en  (emit_issue && (seq_reg[0] == bank)),
          .rd_addr(ptr_reg[5:0]),
          .rd_data(side_rd_data[bank])
      );
    end
  endgenerate

  reg [`IPR_PRE_INDEX_W-1:0] o1_pre_reg;
  reg o1_written_reg;
  reg o1_detected_reg;
  reg [EW-1:0] o1_fo_exp_reg;
  reg [TW-1:0] o1_tag_reg;
  reg [`IPR_FO_W-1:0] o1_fo_reg;
  reg [`IPR_PRE_INDEX_W-1:0] o2_pre_reg;
  reg o2_detect_reg;
  reg [DW-1:0] o2_delay_reg;
  reg [PW-1:0] o2_power_reg;
  reg [TW-1:0] o2_tag_reg;
  reg [`IPR_FO_W-1:0] o2_fo_reg;
  reg [TW-1:0] line_tag_reg;
  reg [`IPR_FO_W-1:0] line_fo_reg;
  reg [`IPR_NOISE_W-1:0] line_noise_reg;
  reg [EW-1:0] line_exp_reg;
  reg [`IPR_K_W-1:0] o1_k_reg;
  reg o1_pass_reg;
  reg [`IPR_K_W-1:0] o2_k_reg;
  reg o2_pass_reg;
  reg o2_cand_reg;
  reg [RW-1:0] o2_root_reg;
  reg [BW-1:0] o2_bin_reg;
  reg [XW-1:0] o2_pos_reg;
  reg [PW-1:0] o2_raw_power_reg;
  reg [EW-1:0] o2_raw_exp_reg;
  reg [`IPR_K_W-1:0] line_k_reg;
  reg line_pass_reg;

  wire [STORE_W-1:0] o1_word = store_rd_data[store_bank_reg];
  wire o1_detect = o1_written_reg && o1_detected_reg;
  wire [DW-1:0] o1_delay = o1_word[PW+EW+:DW];
  wire [PW-1:0] o1_power = o1_word[EW+:PW];
  wire [EW-1:0] o1_exp = o1_word[EW-1:0];
  wire [SIDE_W-1:0] o1_side = side_rd_data[store_bank_reg];
  wire [EW:0] o1_shift = {o1_fo_exp_reg[EW-1], o1_fo_exp_reg} - {o1_exp[EW-1], o1_exp};

  always @(posedge clk) begin
    if (!rst_n) begin
      o1_valid_reg <= 1'b0;
      o2_valid_reg <= 1'b0;
    end else begin
      o1_valid_reg <= emit_issue;
      o2_valid_reg <= o1_valid_reg;
    end
  end

  always @(posedge clk) begin
    o1_pre_reg       <= ptr_reg[5:0];
    o1_written_reg   <= written_reg[seq_reg[0]][ptr_reg[5:0]];
    o1_detected_reg  <= detected_reg[seq_reg[0]][ptr_reg[5:0]];
    store_bank_reg   <= seq_reg[0];
    o1_fo_exp_reg    <= exp_reg[seq_reg];
    o1_tag_reg       <= tag_reg[seq_reg];
    o1_fo_reg        <= fo_reg[seq_reg];
    o2_pre_reg       <= o1_pre_reg;
    o2_detect_reg    <= o1_detect;
    o2_delay_reg     <= o1_detect ? o1_delay : {DW{1'b0}};
    o2_power_reg     <= (!o1_detect || o1_shift >= 9'd32) ? {PW{1'b0}} : o1_power >> o1_shift;
    o2_tag_reg       <= o1_tag_reg;
    o2_fo_reg        <= o1_fo_reg;
    o1_k_reg         <= k_reg[seq_reg];
    o1_pass_reg      <= pass_reg[seq_reg];
    o2_k_reg         <= o1_k_reg;
    o2_pass_reg      <= o1_pass_reg;
    o2_cand_reg      <= o1_detect && o1_side[SIDE_W-1];
    o2_root_reg      <= o1_side[BW+XW+:RW];
    o2_bin_reg       <= o1_side[XW+:BW];
    o2_pos_reg       <= o1_side[XW-1:0];
    o2_raw_power_reg <= o1_power;
    o2_raw_exp_reg   <= o1_exp;
    if (line_issue) begin
      line_tag_reg   <= tag_reg[seq_reg];
      line_fo_reg    <= fo_reg[seq_reg];
      line_noise_reg <= noise_reg[seq_reg];
      line_exp_reg   <= exp_reg[seq_reg];
      line_k_reg     <= k_reg[seq_reg];
      line_pass_reg  <= pass_reg[seq_reg];
    end
  end

  assign emit_seq     = seq_reg;
  assign dr_valid     = o2_valid_reg;
  assign dr_tag       = o2_tag_reg;
  assign dr_fo        = o2_fo_reg;
  assign dr_pre       = o2_pre_reg;
  assign dr_detect    = o2_detect_reg;
  assign dr_delay     = o2_delay_reg;
  assign dr_power     = o2_power_reg;
  assign dr_k         = o2_k_reg;
  assign dr_pass      = o2_pass_reg;
  assign dr_cand      = o2_cand_reg;
  assign dr_root      = o2_root_reg;
  assign dr_bin       = o2_bin_reg;
  assign dr_pos       = o2_pos_reg;
  assign dr_raw_power = o2_raw_power_reg;
  assign dr_raw_exp   = o2_raw_exp_reg;
  assign dr_fo_valid  = fo_valid_reg;
  assign dr_fo_tag    = line_tag_reg;
  assign dr_fo_index  = line_fo_reg;
  assign dr_noise     = line_noise_reg;
  assign dr_exp       = line_exp_reg;
  assign dr_fo_k      = line_k_reg;
  assign dr_fo_pass   = line_pass_reg;
  assign dr_occ_done  = occ_done_reg;
  assign dr_occ_tag   = line_tag_reg;

  wire unused_ok = &{1'b0, division_busy};

endmodule
