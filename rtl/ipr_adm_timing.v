`include "ipr_defs.vh"

// reserved descriptor bits and fields checked elsewhere arrive with the words
/* verilator lint_off UNUSEDSIGNAL */
module ipr_adm_timing (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           start,
    input  wire [   `IPR_DESC_WORD_W-1:0] word0,
    input  wire [   `IPR_DESC_WORD_W-1:0] word1,
    input  wire [   `IPR_DESC_WORD_W-1:0] word2,
    input  wire [   `IPR_DESC_WORD_W-1:0] word3,
    input  wire [   `IPR_DESC_WORD_W-1:0] word4,
    input  wire [ 4*`IPR_DESC_WORD_W-1:0] bin_words,
    input  wire [     `IPR_TOFFSET_W-1:0] timing_offset,
    input  wire [        `IPR_TIME_W-1:0] tm_count,
    input  wire [         `IPR_SFN_W-1:0] tm_sfn,
    input  wire [`IPR_FRAME_SAMPLE_W-1:0] tm_fsample,
    output reg                            done,
    output reg                            invalid,
    output reg                            frame_past,
    output reg                            region_fail,
    output reg                            long_class,
    output reg  [         `IPR_DEC_W-1:0] dec,
    output reg  [    `IPR_FFT_LOG2_W-1:0] fft_log2,
    output reg  [    `IPR_FFT_LOG2_W-1:0] ifft_log2,
    output reg  [     `IPR_SEQ_LEN_W-1:0] seq_len,
    output reg  [        `IPR_LSYM_W-1:0] lsym,
    output reg  [        `IPR_KEPT_W-1:0] kept,
    output reg  [        `IPR_TIME_W-1:0] arm_time,
    output reg  [        `IPR_TIME_W-1:0] seq_time,
    output reg  [        `IPR_TIME_W-1:0] last_time,
    output reg  [        `IPR_TIME_W-1:0] order_end
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam TW = `IPR_TIME_W;
  localparam STAGES = 10;
  localparam [16:0] HALF_SUBFRAME = 17'd61440;
  localparam [16:0] SUBFRAME_LEN = 17'd122880;

  // descriptor fields
  wire [                1:0] scs = word0[`IPR_D0_SCS];
  wire [   `IPR_LCODE_W-1:0] lcode = word0[`IPR_D0_LCODE];
  wire                       wide = word0[`IPR_D0_WIDE];
  wire [`IPR_FDM_LOG2_W-1:0] fdm_log2 = word0[`IPR_D0_FDM_LOG2];
  wire [    `IPR_NREP_W-1:0] nrep = word0[`IPR_D0_NREP];
  wire [   `IPR_SMASK_W-1:0] smask = word0[`IPR_D0_SMASK];
  wire [       `IPR_K_W-1:0] cancel_count = word0[`IPR_D0_K];
  wire [   `IPR_NROOT_W-1:0] nroot = word1[`IPR_D1_NROOT];
  wire [    `IPR_NPRE_W-1:0] npre = word1[`IPR_D1_NPRE];
  wire [     `IPR_SFN_W-1:0] sfn = word2[`IPR_D2_SFN];
  wire [`IPR_SUBFRAME_W-1:0] subframe = word2[`IPR_D2_SUBFRAME];
  wire                       nslot = word2[`IPR_D2_NSLOT];
  wire [                3:0] l0 = word2[`IPR_D2_L0];
  wire [                2:0] nt = word2[`IPR_D2_NT];
  wire [                3:0] ndur = word2[`IPR_D2_NDUR];
  wire [               16:0] cp = word3[`IPR_D3_CP];
  wire [               16:0] nu = word4[`IPR_D4_NU];

  // mode table
  reg                        mode_ok;
  reg                        mode_long;
  reg                        mode_mu;
  reg  [     `IPR_DEC_W-1:0] mode_dec;
  reg  [`IPR_FFT_LOG2_W-1:0] mode_fft;
  reg  [`IPR_FFT_LOG2_W-1:0] mode_ifft;
  reg  [               16:0] mode_nu;
  reg  [ `IPR_SEQ_LEN_W-1:0] mode_len;

  always @(*) begin
    mode_ok   = 1'b1;
    mode_long = 1'b0;
    mode_mu   = 1'b0;
    mode_dec  = `IPR_DEC_2;
    mode_fft  = 4'd11;
    mode_ifft = 4'd8;
    mode_nu   = 17'd4096;
    case (lcode)
      `IPR_L_139: mode_len = 11'd139;
      `IPR_L_571: mode_len = 11'd571;
      `IPR_L_839: mode_len = 11'd839;
      default:    mode_len = 11'd1151;
    endcase
    case (scs)
      `IPR_SCS_1K25: begin
        mode_ok   = (lcode == `IPR_L_839) && !wide;
        mode_long = 1'b1;
        mode_dec  = `IPR_DEC_12;
        mode_fft  = 4'd13;
        mode_ifft = 4'd10;
        mode_nu   = 17'd98304;
      end
      `IPR_SCS_5K: begin
        mode_ok   = (lcode == `IPR_L_839);
        mode_long = 1'b1;
        mode_dec  = wide ? `IPR_DEC_3 : `IPR_DEC_12;
        mode_fft  = wide ? 4'd13 : 4'd11;
        mode_ifft = 4'd10;
        mode_nu   = 17'd24576;
      end
      `IPR_SCS_15K: begin
        mode_ok   = (lcode == `IPR_L_1151) || (lcode == `IPR_L_139 && !wide);
        mode_dec  = wide ? `IPR_DEC_1 : `IPR_DEC_2;
        mode_fft  = wide ? 4'd13 : 4'd12;
        mode_ifft = (lcode == `IPR_L_139) ? 4'd8 : 4'd11;
        mode_nu   = 17'd8192;
      end
      default: begin
        mode_ok   = (lcode == `IPR_L_571) || (lcode == `IPR_L_139 && !wide);
        mode_mu   = 1'b1;
        mode_dec  = wide ? `IPR_DEC_1 : `IPR_DEC_2;
        mode_fft  = wide ? 4'd12 : 4'd11;
        mode_ifft = (lcode == `IPR_L_139) ? 4'd8 : 4'd10;
        mode_nu   = 17'd4096;
      end
    endcase
  end

  // valid chain
  reg [STAGES-1:0] valid_reg;

  // the stages recompute every cycle from header fields that stay put until
  // the next start, so a shift chain only has to count the pipeline depth
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
      done <= 1'b0;
    end else if (start) begin
      valid_reg <= {{(STAGES - 1) {1'b0}}, 1'b1};
      done <= 1'b0;
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], 1'b0};
      done <= done | valid_reg[STAGES-1];
    end
  end

  // stage 1: mode, symbol and frame base
  reg [TW-1:0] base_reg;
  reg [`IPR_SFN_W-1:0] frame_diff_reg;
  reg [7:0] lsym_reg;
  reg mu_reg;
  reg short_reg;
  reg [20:0] rep_len_reg;
  reg field_bad_reg;

  wire [6:0] nt_ndur = ({3'd0, ndur} & {7{nt[0]}}) + ({2'd0, ndur, 1'b0} & {7{nt[1]}}) +
      ({1'd0, ndur, 2'b0} & {7{nt[2]}});
  wire [20:0] nrep3 = {17'd0, nrep} + {16'd0, nrep, 1'b0};

  reg [TW-1:0] count_in_reg;
  reg [`IPR_FRAME_SAMPLE_W-1:0] fsample_in_reg;

  // the frame base is taken from registered labels one stage later, because
  // the count ports arrive late in the clock
  always @(posedge clk) begin
    if (start) begin
      count_in_reg   <= tm_count;
      fsample_in_reg <= tm_fsample;
      frame_diff_reg <= sfn - tm_sfn;
    end
    base_reg <= count_in_reg - {{(TW - 21) {1'b0}}, fsample_in_reg};
    lsym_reg <= {4'd0, l0} + {1'b0, nt_ndur} + (nslot ? 8'd14 : 8'd0);
    mu_reg <= mode_mu;
    short_reg <= !mode_long;
    if (scs == `IPR_SCS_1K25) rep_len_reg <= nrep3 << 15;
    else if (scs == `IPR_SCS_5K) rep_len_reg <= nrep3 << 13;
    else if (mode_mu) rep_len_reg <= {5'd0, nrep, 12'd0};
    else rep_len_reg <= {4'd0, nrep, 13'd0};
    field_bad_reg <= !mode_ok || nu != mode_nu || nrep == 4'd0 || nrep > 4'd12 || smask == 8'd0 ||
        nroot == 7'd0 || nroot > 7'd64 || npre == 7'd0 || npre > 7'd64 || (nslot && !mode_mu) ||
        l0 > 4'd13 || subframe > 4'd9 || cancel_count > `IPR_K_MAX;
    long_class <= mode_long;
    dec <= mode_dec;
    fft_log2 <= mode_fft;
    ifft_log2 <= mode_ifft;
    seq_len <= mode_len;
    kept <= {16'd0, nrep} << mode_fft;
  end

  // region limit of the occupied bin_words
  reg [11:0] region_limit;
  reg [7:0] bin_bad;
  reg [7:0] fo_mask;
  integer f;

  always @(*) begin
    case (fdm_log2)
      2'd0: fo_mask = 8'h01;
      2'd1: fo_mask = 8'h03;
      2'd2: fo_mask = 8'h0f;
      default: fo_mask = 8'hff;
    endcase
  end

  always @(*) begin
    case (mode_fft)
      4'd11:   region_limit = 12'd870;
      4'd12:   region_limit = 12'd1740;
      default: region_limit = 12'd3481;
    endcase
  end

  always @(posedge clk) begin
    for (f = 0; f < 8; f = f + 1) begin
      bin_bad[f] <= ($signed(bin_words[16*f+:16]) < -$signed({4'd0, region_limit})) ||
          ($signed({bin_words[16*f+15], bin_words[16*f+:16]}) + $signed({6'd0, mode_len}) - 17'sd1 >
           $signed({5'd0, region_limit}));
    end
  end

  // overlap of the frequency occasions
  localparam NFO = 8;

  reg [17*NFO-1:0] bin_end_reg;
  wire [NFO*NFO-1:0] pair_overlap;
  reg overlap_reg;
  integer occasion;

  always @(posedge clk) begin
    for (occasion = 0; occasion < NFO; occasion = occasion + 1) begin
      bin_end_reg[17*occasion+:17] <= {bin_words[16*occasion+15], bin_words[16*occasion+:16]} +
          {6'd0, mode_len};
    end
  end

  // two occasions overlap when each starts before the other one ends
  genvar first;
  genvar second;
  generate
    for (first = 0; first < NFO; first = first + 1) begin : g_first
      for (second = 0; second < NFO; second = second + 1) begin : g_second
        if (second > first) begin : g_pair
          reg hit_reg;
          wire signed [16:0] first_start = {bin_words[16*first+15], bin_words[16*first+:16]};
          wire signed [16:0] second_start = {bin_words[16*second+15], bin_words[16*second+:16]};
          wire signed [16:0] first_end = bin_end_reg[17*first+:17];
          wire signed [16:0] second_end = bin_end_reg[17*second+:17];
          wire second_early = second_start < first_end;
          wire first_early = first_start < second_end;

          always @(posedge clk) begin
            hit_reg <= fo_mask[second] && second_early && first_early;
          end

          assign pair_overlap[NFO*first+second] = hit_reg;
        end else begin : g_none
          assign pair_overlap[NFO*first+second] = 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    overlap_reg <= |pair_overlap;
  end

  // stage 2: symbol start products and frame offset
  reg [17:0] sym_prod_reg;
  reg [1:0] ext_count_reg;
  reg [16:0] frame_mult_reg;
  reg lsym_bad_reg;
  reg frame_past_reg;

  wire [17:0] lsym18 = {10'd0, lsym_reg};

  always @(posedge clk) begin
    if (mu_reg) sym_prod_reg <= (lsym18 << 12) + (lsym18 << 8) + (lsym18 << 5);
    else sym_prod_reg <= (lsym18 << 13) + (lsym18 << 9) + (lsym18 << 6);
    ext_count_reg <= {1'b0, lsym_reg != 8'd0} + {1'b0, lsym_reg > (mu_reg ? 8'd14 : 8'd7)};
    frame_mult_reg <= ({7'd0, frame_diff_reg} << 6) + ({7'd0, frame_diff_reg} << 3) +
        ({7'd0, frame_diff_reg} << 1) + {7'd0, frame_diff_reg};
    lsym_bad_reg <= lsym_reg >= (mu_reg ? 8'd28 : 8'd14);
    frame_past_reg <= frame_diff_reg[9];
  end

  // stage 3: symbol start, frame start
  reg [  17:0] t0_reg;
  reg [TW-1:0] frame_start_reg;
  reg [TW-1:0] subframe_off_reg;

  always @(posedge clk) begin
    t0_reg <= sym_prod_reg + {10'd0, ext_count_reg, 6'd0};
    frame_start_reg <= base_reg + {{(TW - 31) {1'b0}}, frame_mult_reg, 14'd0};
    subframe_off_reg <= {{(TW - 21) {1'b0}}, ({4'd0, subframe} << 4) - {4'd0, subframe}, 13'd0};
  end

  // stage 4: end of the repetitions, subframe start
  reg [  20:0] t_end_reg;
  reg [TW-1:0] subframe_start_reg;

  always @(posedge clk) begin
    t_end_reg <= {3'd0, t0_reg} + {4'd0, cp} + rep_len_reg;
    subframe_start_reg <= frame_start_reg + subframe_off_reg;
  end

  // stage 5: prefix extension at the 0.5 ms instants
  reg [17:0] cp_ext_reg;
  reg [TW-1:0] occ_start_reg;

  wire inst0 = t0_reg == 18'd0;
  wire inst1 = t0_reg <= {1'b0, HALF_SUBFRAME} && t_end_reg >= {4'd0, HALF_SUBFRAME};
  wire inst2 = t_end_reg >= {4'd0, SUBFRAME_LEN};
  wire [1:0] inst_count = {1'b0, inst0} + {1'b0, inst1} + {1'b0, inst2};

  always @(posedge clk) begin
    cp_ext_reg <= {1'b0, cp} + (short_reg ? {10'd0, inst_count, 6'd0} : 18'd0);
    occ_start_reg <= subframe_start_reg + {{(TW - 18) {1'b0}}, t0_reg};
  end

  // stage 6: prefix and timing offset
  localparam LOW_W = 20;
  localparam HIGH_W = TW - LOW_W;

  reg [TW-1:0] prefix_reg;
  reg [HIGH_W-1:0] start_up_reg;
  reg [HIGH_W-1:0] start_down_reg;

  always @(posedge clk) begin
    prefix_reg <= {{(TW - 18) {1'b0}}, cp_ext_reg} + {{(TW - 18) {timing_offset[17]}}, timing_offset};
    start_up_reg <= occ_start_reg[TW-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
    start_down_reg <= occ_start_reg[TW-1:LOW_W] - {{(HIGH_W - 1) {1'b0}}, 1'b1};
  end

  // stage 7: sequence start
  // the prefix fits in 20 signed bits, so only the low bits are added and the
  // high bits are selected from the occasion start and its two neighbours
  // precomputed in stage 6, which keeps the full 32-bit carry out of the stage
  reg [TW-1:0] seq_reg;
  wire [LOW_W:0] seq_low = {1'b0, occ_start_reg[LOW_W-1:0]} + {1'b0, prefix_reg[LOW_W-1:0]};
  wire prefix_negative = prefix_reg[TW-1];

  always @(posedge clk) begin
    seq_reg[LOW_W-1:0] <= seq_low[LOW_W-1:0];
    if (seq_low[LOW_W] && !prefix_negative) seq_reg[TW-1:LOW_W] <= start_up_reg;
    else if (!seq_low[LOW_W] && prefix_negative) seq_reg[TW-1:LOW_W] <= start_down_reg;
    else seq_reg[TW-1:LOW_W] <= occ_start_reg[TW-1:LOW_W];
  end

  // stage 8: last kept sample and arm point
  always @(posedge clk) begin
    seq_time  <= seq_reg;
    last_time <= seq_reg + {{(TW - 21) {1'b0}}, rep_len_reg} - {{(TW - 1) {1'b0}}, 1'b1};
    arm_time  <= seq_reg - ((dec == `IPR_DEC_1 || dec == `IPR_DEC_2) ? 32'd256 : 32'd2048);
  end

  // stage 9: order reference and verdicts
  always @(posedge clk) begin
    order_end <= last_time + ((dec == `IPR_DEC_1 || dec == `IPR_DEC_2) ? 32'd129 : 32'd1025);
    invalid <= field_bad_reg || lsym_bad_reg || overlap_reg;
    region_fail <= |(bin_bad & fo_mask);
    frame_past <= frame_past_reg;
    lsym <= (field_bad_reg || lsym_bad_reg || overlap_reg) ? 5'd0 : lsym_reg[4:0];
  end

endmodule
