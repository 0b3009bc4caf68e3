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
  localparam DW = `IPR_DELAY_W;
  localparam PIECE_W = 3 * PW + 12;
  localparam STORE_W = 1 + DW + PW + EW;
  localparam NPRE = 64;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CTX = 4'd1;
  localparam [3:0] ST_PREP = 4'd2;
  localparam [3:0] ST_PASS = 4'd3;
  localparam [3:0] ST_NOISE = 4'd4;
  localparam [3:0] ST_LEVEL = 4'd5;
  localparam [3:0] ST_WINDOWS = 4'd6;
  localparam [3:0] ST_NEXT = 4'd7;
  localparam [3:0] ST_FO_DIV = 4'd8;
  localparam [3:0] ST_FO_EMIT = 4'd9;
  localparam [3:0] ST_FO_DONE = 4'd10;
  localparam [3:0] ST_OCC_DONE = 4'd11;
  localparam LEVEL_CYCLES = 3'd4;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg fo_open_reg;
  reg [6:0] pre_ptr_reg;
  reg [6:0] fo_count_reg;
  reg [NPRE-1:0] written_reg;
  reg [2:0] level_count_reg;
  reg [6:0] emit_reg;
  reg [2:0] emit_busy_reg;
  reg fo_valid_reg;
  reg occ_done_reg;

  // profile and occasion parameters
  reg [TW-1:0] tag_reg;
  reg [2:0] fo_reg;
  reg [5:0] root_reg;
  reg [11:0] base_reg;
  reg [3:0] log2n_reg;
  reg [EW-1:0] exp_reg;
  reg [47:0] sum_reg;
  reg last_reg;
  reg [1:0] lcode_reg;
  reg [1:0] dec_reg;
  reg [3:0] fft_log2_reg;
  reg [6:0] npre_reg;
  reg [6:0] nroot_reg;
  reg [15:0] alpha_reg;
  reg [15:0] beta_reg;
  reg [6:0] pre_first_reg;
  reg [6:0] pre_count_reg;
  reg [7:0] win_count_reg;

  wire accept = (state_reg == ST_IDLE) && pf_valid;
  wire res_valid;
  wire [5:0] res_index;
  wire res_detect;
  wire [DW-1:0] res_delay;
  wire [PW-1:0] res_power;
  wire [5:0] store_wr_addr;
  wire prep_done;
  wire [6:0] prep_next;
  wire [6:0] prep_count;
  wire [7:0] prep_windows;
  wire scan_done;
  wire windows_done;
  wire peak_done;
  wire div_busy;
  wire div_done;
  wire [31:0] div_quotient;
  wire [42:0] noise_sum;
  wire [11:0] noise_count;
  wire fo_end = last_reg || ({1'b0, root_reg} >= nroot_reg - 7'd1);
  wire emit_issue = (state_reg == ST_FO_EMIT) && (emit_reg != npre_reg);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:     if (pf_valid) state_next = ST_CTX;
      ST_CTX:      state_next = ST_PREP;
      ST_PREP:     if (prep_done) state_next = ST_PASS;
      ST_PASS:     if (scan_done) state_next = ST_NOISE;
      ST_NOISE:    if (noise_count == 12'd0 || div_done) state_next = ST_LEVEL;
      ST_LEVEL:    if (level_count_reg == LEVEL_CYCLES) state_next = ST_WINDOWS;
      ST_WINDOWS:  if (peak_done) state_next = ST_NEXT;
      ST_NEXT:     state_next = fo_end ? ST_FO_DIV : ST_IDLE;
      ST_FO_DIV:   if (div_done) state_next = ST_FO_EMIT;
      ST_FO_EMIT:  if (!emit_issue && emit_busy_reg == 3'd0) state_next = ST_FO_DONE;
      ST_FO_DONE:  state_next = last_reg ? ST_OCC_DONE : ST_IDLE;
      ST_OCC_DONE: state_next = ST_IDLE;
      default:     state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      fo_open_reg     <= 1'b0;
      pre_ptr_reg     <= 7'd0;
      fo_count_reg    <= 7'd0;
      written_reg     <= {NPRE{1'b0}};
      level_count_reg <= 3'd0;
      emit_reg        <= 7'd0;
      emit_busy_reg   <= 3'd0;
      fo_valid_reg    <= 1'b0;
      occ_done_reg    <= 1'b0;
    end else begin
      state_reg     <= state_next;
      emit_busy_reg <= {emit_busy_reg[1:0], emit_issue};
      fo_valid_reg  <= (state_reg == ST_FO_DONE);
      occ_done_reg  <= (state_reg == ST_OCC_DONE);
      if (state_reg == ST_CTX && !fo_open_reg) begin
        fo_open_reg  <= 1'b1;
        pre_ptr_reg  <= 7'd0;
        fo_count_reg <= 7'd0;
        written_reg  <= {NPRE{1'b0}};
      end
      if (prep_done && state_reg == ST_PREP) begin
        pre_ptr_reg <= prep_next;
      end
      if (state_reg == ST_NOISE && state_next == ST_LEVEL) begin
        fo_count_reg <= fo_count_reg + 7'd1;
      end
      level_count_reg <= (state_reg == ST_LEVEL) ? level_count_reg + 3'd1 : 3'd0;
      if (res_valid) begin
        written_reg[store_wr_addr] <= 1'b1;
      end
      if (state_reg == ST_FO_DIV) begin
        emit_reg <= 7'd0;
      end else if (emit_issue) begin
        emit_reg <= emit_reg + 7'd1;
      end
      if (state_reg == ST_FO_DONE) begin
        fo_open_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tag_reg   <= pf_tag;
      fo_reg    <= pf_fo;
      root_reg  <= pf_root;
      base_reg  <= pf_base;
      log2n_reg <= pf_log2n;
      exp_reg   <= pf_exp;
      sum_reg   <= pf_sum;
      last_reg  <= pf_last;
    end
    if (state_reg == ST_CTX) begin
      lcode_reg     <= ctx_rd_hdr[`IPR_CX_LCODE];
      dec_reg       <= ctx_rd_hdr[`IPR_CX_DEC];
      fft_log2_reg  <= ctx_rd_hdr[`IPR_CX_FFT_LOG2];
      npre_reg      <= ctx_rd_hdr[`IPR_CX_NPRE];
      nroot_reg     <= ctx_rd_hdr[`IPR_CX_NROOT];
      alpha_reg     <= ctx_rd_ax[`IPR_AX_ALPHA];
      beta_reg      <= ctx_rd_ax[`IPR_AX_BETA];
      pre_first_reg <= fo_open_reg ? pre_ptr_reg : 7'd0;
    end
    if (prep_done && state_reg == ST_PREP) begin
      pre_count_reg <= prep_count;
      win_count_reg <= prep_windows;
    end
  end

  // alpha level from the mean bin, two 16 by 16 products and one add
  wire [47:0] mean_full = sum_reg >> log2n_reg;
  reg  [31:0] mean_reg;
  reg  [31:0] alpha_low_reg;
  reg  [31:0] alpha_high_reg;
  reg  [39:0] alpha_level_reg;

  always @(posedge clk) begin
    mean_reg        <= (mean_full[47:32] != 16'd0) ? 32'hffffffff : mean_full[31:0];
    alpha_low_reg   <= alpha_reg * mean_reg[15:0];
    alpha_high_reg  <= alpha_reg * mean_reg[31:16];
    alpha_level_reg <= {alpha_high_reg, 8'd0} + {16'd0, alpha_low_reg[31:8]};
  end

  // profile noise floor, then the beta level and the occasion sum
  reg [31:0] noise_reg;
  reg [31:0] beta_low_reg;
  reg [31:0] beta_high_reg;
  reg [39:0] beta_level_reg;

  always @(posedge clk) begin
    if (state_reg == ST_NOISE) begin
      noise_reg <= (noise_count == 12'd0) ? mean_reg : div_quotient;
    end
    beta_low_reg   <= beta_reg * noise_reg[15:0];
    beta_high_reg  <= beta_reg * noise_reg[31:16];
    beta_level_reg <= {beta_high_reg, 8'd0} + {16'd0, beta_low_reg[31:8]};
  end

  reg [37:0] fo_sum_reg;
  reg [EW-1:0] fo_exp_reg;
  reg [37:0] acc_old_reg;
  reg [37:0] acc_new_reg;
  reg [19:0] acc_low_reg;
  wire [EW:0] exp_rise = {exp_reg[EW-1], exp_reg} - {fo_exp_reg[EW-1], fo_exp_reg};
  wire [EW:0] exp_fall = -exp_rise;
  wire rises = !exp_rise[EW] && (exp_rise != {(EW + 1) {1'b0}});
  wire first_profile = (fo_count_reg == 7'd1);

  always @(posedge clk) begin
    if (state_reg == ST_LEVEL && level_count_reg == 3'd0) begin
      if (first_profile) begin
        acc_old_reg <= 38'd0;
        acc_new_reg <= {6'd0, noise_reg};
      end else if (rises) begin
        acc_old_reg <= (exp_rise >= 9'd38) ? 38'd0 : fo_sum_reg >> exp_rise;
        acc_new_reg <= {6'd0, noise_reg};
      end else begin
        acc_old_reg <= fo_sum_reg;
        acc_new_reg <= (exp_fall >= 9'd38) ? 38'd0 : {6'd0, noise_reg} >> exp_fall;
      end
    end
    if (state_reg == ST_LEVEL && level_count_reg == 3'd1) begin
      acc_low_reg <= {1'b0, acc_old_reg[18:0]} + {1'b0, acc_new_reg[18:0]};
      if (first_profile || rises) begin
        fo_exp_reg <= exp_reg;
      end
    end
    if (state_reg == ST_LEVEL && level_count_reg == 3'd2) begin
      fo_sum_reg <= {
        acc_old_reg[37:19] + acc_new_reg[37:19] + {18'd0, acc_low_reg[19]}, acc_low_reg[18:0]
      };
    end
  end

  // noise floors by the iterative divider, the profile's first, then the occasion's
  wire div_start = (state_reg == ST_PASS && scan_done && noise_count != 12'd0) ||
      (state_reg == ST_NEXT && fo_end);
  wire [42:0] div_numerator = (state_reg == ST_NEXT) ? {5'd0, fo_sum_reg} : noise_sum;
  wire [11:0] div_denominator = (state_reg == ST_NEXT) ? {5'd0, fo_count_reg} : noise_count;

  ipr_div_iter #(
      .NUM_W(43),
      .DEN_W(12),
      .QUO_W(32)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .busy       (div_busy),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  // preamble walk and window geometry
  wire prep_start = (state_reg == ST_CTX);
  wire win_valid;
  wire [7:0] win_index;
  wire [7:0] win_id;
  wire [10:0] win_start;
  wire [10:0] win_end;
  wire [20:0] win_pos;
  wire [20:0] win_len;
  wire win_wide;

  ipr_det_prep u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (prep_start),
      .tag       (tag_reg),
      .root      (root_reg),
      .pre_first (fo_open_reg ? pre_ptr_reg : 7'd0),
      .npre      (ctx_rd_hdr[`IPR_CX_NPRE]),
      .lcode     (ctx_rd_hdr[`IPR_CX_LCODE]),
      .log2n     (log2n_reg),
      .pt_rd_en  (pt_rd_en),
      .pt_rd_addr(pt_rd_addr),
      .pt_rd_data(pt_rd_data),
      .done      (prep_done),
      .pre_next  (prep_next),
      .pre_count (prep_count),
      .win_count (prep_windows),
      .win_valid (win_valid),
      .win_index (win_index),
      .win_id    (win_id),
      .win_start (win_start),
      .win_end   (win_end),
      .win_pos   (win_pos),
      .win_len   (win_len),
      .win_wide  (win_wide)
  );

  // single pass over the profile
  wire look_en;
  wire [10:0] look_start;
  wire [10:0] look_end;
  wire [7:0] look_owner;
  wire [7:0] look_target;
  wire look_target_valid;
  wire piece_rd_en;
  wire [1:0] piece_rd_quarter;
  wire [7:0] piece_rd_id;
  wire [PIECE_W-1:0] piece_rd_data;
  wire [4*PIECE_W-1:0] heads;
  wire [3:0] heads_at_boundary;
  wire [4*PW-1:0] first_powers;
  wire [4*PW-1:0] last_powers;
  wire read_done;

  ipr_det_scan #(
      .PIECE_W(PIECE_W)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (prep_start),
      .mark_valid       (win_valid),
      .mark_id          (win_id),
      .mark_start       (win_start),
      .mark_end         (win_end),
      .mark_wide        (win_wide),
      .start            (state_reg == ST_PREP && prep_done),
      .base             (base_reg),
      .log2n            (log2n_reg),
      .alpha_level      (alpha_level_reg),
      .pb_rd_en         (pb_rd_en),
      .pb_rd_addr       (pb_rd_addr),
      .pb_rd_data       (pb_rd_data),
      .read_done        (read_done),
      .done             (scan_done),
      .noise_sum        (noise_sum),
      .noise_count      (noise_count),
      .look_en          (look_en),
      .look_start       (look_start),
      .look_end         (look_end),
      .look_owner       (look_owner),
      .look_target      (look_target),
      .look_target_valid(look_target_valid),
      .piece_rd_en      (piece_rd_en),
      .piece_rd_quarter (piece_rd_quarter),
      .piece_rd_id      (piece_rd_id),
      .piece_rd_data    (piece_rd_data),
      .heads            (heads),
      .heads_at_boundary(heads_at_boundary),
      .first_powers     (first_powers),
      .last_powers      (last_powers)
  );

  // windows, one a clock
  wire windows_start = (state_reg == ST_LEVEL) && (level_count_reg == LEVEL_CYCLES);
  wire peak_valid;
  wire peak_found;
  wire [PW-1:0] peak_power;
  wire [10:0] peak_bin;
  wire [7:0] peak_finder;
  wire [7:0] peak_holder;
  wire [20:0] peak_t256;

  ipr_det_window #(
      .PIECE_W(PIECE_W)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .win_valid        (win_valid),
      .win_index        (win_index),
      .win_id           (win_id),
      .win_start        (win_start),
      .win_end          (win_end),
      .win_pos          (win_pos),
      .win_len          (win_len),
      .win_wide         (win_wide),
      .start            (windows_start),
      .count            (win_count_reg),
      .lcode            (lcode_reg),
      .log2n            (log2n_reg),
      .beta_level       (beta_level_reg),
      .look_en          (look_en),
      .look_start       (look_start),
      .look_end         (look_end),
      .look_owner       (look_owner),
      .look_target      (look_target),
      .look_target_valid(look_target_valid),
      .piece_rd_en      (piece_rd_en),
      .piece_rd_quarter (piece_rd_quarter),
      .piece_rd_id      (piece_rd_id),
      .piece_rd_data    (piece_rd_data),
      .heads            (heads),
      .heads_at_boundary(heads_at_boundary),
      .first_powers     (first_powers),
      .last_powers      (last_powers),
      .peak_valid       (peak_valid),
      .peak_found       (peak_found),
      .peak_power       (peak_power),
      .peak_bin         (peak_bin),
      .peak_finder      (peak_finder),
      .peak_holder      (peak_holder),
      .peak_t256        (peak_t256),
      .done             (windows_done)
  );

  // leakage mask and decisions

  ipr_det_peak u_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (windows_start),
      .lcode      (lcode_reg),
      .log2n      (log2n_reg),
      .dec        (dec_reg),
      .fft_log2   (fft_log2_reg),
      .pre_count  (pre_count_reg),
      .peak_valid (peak_valid),
      .peak_found (peak_found),
      .peak_power (peak_power),
      .peak_bin   (peak_bin),
      .peak_finder(peak_finder),
      .peak_holder(peak_holder),
      .peak_t256  (peak_t256),
      .peaks_done (windows_done),
      .res_valid  (res_valid),
      .res_index  (res_index),
      .res_detect (res_detect),
      .res_delay  (res_delay),
      .res_power  (res_power),
      .done       (peak_done)
  );

  // results of the frequency occasion, aligned to its exponent on the way out
  assign store_wr_addr = pre_first_reg[5:0] + res_index;
  wire [STORE_W-1:0] store_rd_data;

  ipr_ram_dp #(
      .DEPTH(NPRE),
      .WIDTH(STORE_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (res_valid),
      .wr_addr(store_wr_addr),
      .wr_data({res_detect, res_delay, res_power, exp_reg}),
      .rd_en  (emit_issue),
      .rd_addr(emit_reg[5:0]),
      .rd_data(store_rd_data)
  );

  reg o1_valid_reg;
  reg [5:0] o1_pre_reg;
  reg o1_written_reg;
  reg o2_valid_reg;
  reg [5:0] o2_pre_reg;
  reg o2_detect_reg;
  reg [DW-1:0] o2_delay_reg;
  reg [PW-1:0] o2_power_reg;
  reg [31:0] fo_noise_reg;

  wire o1_detect = o1_written_reg && store_rd_data[STORE_W-1];
  wire [DW-1:0] o1_delay = store_rd_data[PW+EW+:DW];
  wire [PW-1:0] o1_power = store_rd_data[EW+:PW];
  wire [EW-1:0] o1_exp = store_rd_data[EW-1:0];
  wire [EW:0] o1_shift = {fo_exp_reg[EW-1], fo_exp_reg} - {o1_exp[EW-1], o1_exp};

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
    o1_pre_reg     <= emit_reg[5:0];
    o1_written_reg <= written_reg[emit_reg[5:0]];
    o2_pre_reg     <= o1_pre_reg;
    o2_detect_reg  <= o1_detect;
    o2_delay_reg   <= o1_detect ? o1_delay : {DW{1'b0}};
    o2_power_reg   <= (!o1_detect || o1_shift >= 9'd32) ? {PW{1'b0}} : o1_power >> o1_shift;
    if (state_reg == ST_FO_DIV && div_done) begin
      fo_noise_reg <= div_quotient;
    end
  end

  assign pf_ready    = (state_reg == ST_IDLE);
  assign pf_done     = read_done;
  assign ctx_rd_tag  = (state_reg == ST_IDLE) ? pf_tag : tag_reg;
  assign dr_valid    = o2_valid_reg;
  assign dr_tag      = tag_reg;
  assign dr_fo       = fo_reg;
  assign dr_pre      = o2_pre_reg;
  assign dr_detect   = o2_detect_reg;
  assign dr_delay    = o2_delay_reg;
  assign dr_power    = o2_power_reg;
  assign dr_fo_valid = fo_valid_reg;
  assign dr_fo_tag   = tag_reg;
  assign dr_fo_index = fo_reg;
  assign dr_noise    = fo_noise_reg;
  assign dr_exp      = fo_exp_reg;
  assign dr_occ_done = occ_done_reg;
  assign dr_occ_tag  = tag_reg;

  wire unused_ok = &{
      1'b0,
      mean_full[47:32],
      div_busy,
      sum_reg[7:0],
      npre_reg[6],
      pre_first_reg[6],
      alpha_low_reg[7:0],
      beta_low_reg[7:0],
      ctx_rd_hdr
  };

endmodule
