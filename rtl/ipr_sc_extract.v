`include "ipr_defs.vh"

module ipr_sc_extract #(
    parameter TW      = `IPR_TAG_W,
    parameter CXW     = `IPR_CX_W,
    parameter DW      = `IPR_FFT_OUT_W,
    parameter ADDR_W  = `IPR_SPEC_ADDR_W,
    parameter SHIFT_W = `IPR_SHIFT_W
) (
    input wire clk,
    input wire rst_n,

    // forward transform output
    input wire                       fout_valid,
    input wire [           8*DW-1:0] fout_data,
    input wire [   4*`IPR_BIN_W-1:0] fout_bin,
    input wire                       fout_first,
    input wire                       fout_last,
    input wire [             TW-1:0] fout_tag,
    input wire [  `IPR_STREAM_W-1:0] fout_stream,
    input wire [`IPR_FFT_LOG2_W-1:0] fout_log2n,
    input wire [     `IPR_EXP_W-1:0] fout_exp,

    // context read
    output wire [ TW-1:0] sc_rd_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header carries every field of the occasion, few of them are read here
    input  wire [CXW-1:0] sc_rd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // spectrum store writes
    output reg [              3:0] st_wr_en,
    output reg [              3:0] st_wr_half,
    output reg [`IPR_STREAM_W-1:0] st_wr_stream,
    output reg [     4*ADDR_W-1:0] st_wr_addr,
    output reg [       4*2*DW-1:0] st_wr_data,

    // spectrum complete
    output reg                     sx_valid,
    output reg [           TW-1:0] sx_tag,
    output reg [`IPR_STREAM_W-1:0] sx_stream,
    output reg                     sx_half,
    output reg                     sx_double,
    output reg                     sx_first,
    output reg [    8*SHIFT_W-1:0] sx_shift,
    output reg [   `IPR_EXP_W-1:0] sx_exp,

    // half released by the correlator
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bound checker follows the releases; the latency budget keeps a
    // new occasion out of a half until its release, so nothing here waits on it
    input wire rel_valid,
    input wire rel_half,
    input wire rel_double
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam BW = `IPR_BIN_W;
  localparam SBW = BW + 1;
  localparam DIFW = BW + 2;
  localparam MAGW = DW - 1;

  // stage 1: beat with its context
  reg                       s1_valid_reg;
  reg [           8*DW-1:0] s1_data_reg;
  reg [           4*BW-1:0] s1_bin_reg;
  reg                       s1_first_reg;
  reg                       s1_last_reg;
  reg [             TW-1:0] s1_tag_reg;
  reg [  `IPR_STREAM_W-1:0] s1_stream_reg;
  reg [`IPR_FFT_LOG2_W-1:0] s1_log2n_reg;
  reg [     `IPR_EXP_W-1:0] s1_exp_reg;

  assign sc_rd_tag = fout_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= fout_valid;
    end
  end

  always @(posedge clk) begin
    s1_data_reg   <= fout_data;
    s1_bin_reg    <= fout_bin;
    s1_first_reg  <= fout_first;
    s1_last_reg   <= fout_last;
    s1_tag_reg    <= fout_tag;
    s1_stream_reg <= fout_stream;
    s1_log2n_reg  <= fout_log2n;
    s1_exp_reg    <= fout_exp;
  end

  // occasion parameters
  wire [`IPR_LCODE_W-1:0] lcode = sc_rd_hdr[`IPR_CX_LCODE];
  wire [`IPR_FDM_LOG2_W-1:0] fdm_log2 = sc_rd_hdr[`IPR_CX_FDM_LOG2];
  wire [`IPR_SMASK_W-1:0] smask = sc_rd_hdr[`IPR_CX_SMASK];
  wire [3:0] fdm_count = 4'd1 << fdm_log2;
  wire [8*BW-1:0] occ_bins = {
    sc_rd_hdr[`IPR_CX_BIN7],
    sc_rd_hdr[`IPR_CX_BIN6],
    sc_rd_hdr[`IPR_CX_BIN5],
    sc_rd_hdr[`IPR_CX_BIN4],
    sc_rd_hdr[`IPR_CX_BIN3],
    sc_rd_hdr[`IPR_CX_BIN2],
    sc_rd_hdr[`IPR_CX_BIN1],
    sc_rd_hdr[`IPR_CX_BIN0]
  };

  reg [`IPR_SEQ_LEN_W-1:0] seq_len;
  reg [`IPR_OCC_WORDS_W-1:0] group_words;
  always @(*) begin
    case (lcode)
      `IPR_L_139: begin
        seq_len     = 11'd139;
        group_words = 9'd36;
      end
      `IPR_L_571: begin
        seq_len     = 11'd571;
        group_words = 9'd144;
      end
      `IPR_L_839: begin
        seq_len     = 11'd839;
        group_words = 9'd211;
      end
      default: begin
        seq_len     = 11'd1151;
        group_words = 9'd289;
      end
    endcase
  end

  // lowest stream of the mask
  reg     [`IPR_STREAM_W-1:0] first_stream;
  integer                     i;
  always @(*) begin
    first_stream = 3'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (smask[i]) begin
        first_stream = i[2:0];
      end
    end
  end

  // store half assigned by admission
  wire                   beat_half = sc_rd_hdr[`IPR_CX_HALF];
  wire                   beat_double = sc_rd_hdr[`IPR_CX_DOUBLE];

  // signed bins, offsets into every occasion, magnitudes and sub-banks
  wire    [        BW:0] fft_size = {{BW{1'b0}}, 1'b1} << s1_log2n_reg;
  reg     [4*8*DIFW-1:0] diff;
  reg     [  4*MAGW-1:0] magnitude;
  reg     [     4*2-1:0] sub_bank;
  reg     [     SBW-1:0] signed_bin;
  reg     [      BW-1:0] bin;
  reg     [      DW-1:0] word_i;
  reg     [      DW-1:0] word_q;
  reg     [    MAGW-1:0] mag_i;
  reg     [    MAGW-1:0] mag_q;
  reg     [         1:0] quarter;
  integer                q;
  integer                f;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      bin = s1_bin_reg[q*BW+:BW];
      if ({bin, 1'b0} >= fft_size) begin
        signed_bin = {1'b0, bin} - fft_size;
      end else begin
        signed_bin = {1'b0, bin};
      end
      for (f = 0; f < 8; f = f + 1) begin
        diff[(q*8+f)*DIFW+:DIFW] = {signed_bin[SBW-1], signed_bin}
                    - {{2{occ_bins[f*BW+BW-1]}}, occ_bins[f*BW+:BW]};
      end
      word_i = s1_data_reg[2*q*DW+:DW];
      word_q = s1_data_reg[(2*q+1)*DW+:DW];
      mag_i = word_i[DW-1] ? ~word_i[MAGW-1:0] : word_i[MAGW-1:0];
      mag_q = word_q[DW-1] ? ~word_q[MAGW-1:0] : word_q[MAGW-1:0];
      magnitude[q*MAGW+:MAGW] = mag_i | mag_q;
      case (s1_log2n_reg)
        4'd11:   quarter = bin[10:9];
        4'd12:   quarter = bin[11:10];
        default: quarter = bin[12:11];
      endcase
      sub_bank[q*2+:2] = bin[1:0] + quarter;
    end
  end

  // per-occasion word bases
  reg [ 8*ADDR_W-1:0] occ_base;
  reg [          7:0] occ_half;
  reg [`IPR_FO_W-1:0] f_local;
  always @(*) begin
    for (f = 0; f < 8; f = f + 1) begin
      if (beat_double) begin
        f_local = f[2:0] & ((fdm_count[3:1]) - 3'd1);
        occ_half[f] = ((f[2:0] >> (fdm_log2 - 2'd1)) != 3'd0);
      end else begin
        f_local = f[2:0];
        occ_half[f] = beat_half;
      end
      occ_base[f*ADDR_W+:ADDR_W] = f_local * group_words;
    end
  end

  // stage 2
  reg                      s2_valid_reg;
  reg                      s2_first_reg;
  reg                      s2_last_reg;
  reg                      s2_occ_first_reg;
  reg [            TW-1:0] s2_tag_reg;
  reg [ `IPR_STREAM_W-1:0] s2_stream_reg;
  reg [    `IPR_EXP_W-1:0] s2_exp_reg;
  reg                      s2_half_reg;
  reg                      s2_double_reg;
  reg [          8*DW-1:0] s2_data_reg;
  reg [      4*8*DIFW-1:0] s2_diff_reg;
  reg [        4*MAGW-1:0] s2_magnitude_reg;
  reg [           4*2-1:0] s2_sub_bank_reg;
  reg [`IPR_SEQ_LEN_W-1:0] s2_seq_len_reg;
  reg [               3:0] s2_fdm_count_reg;
  reg [      8*ADDR_W-1:0] s2_base_reg;
  reg [               7:0] s2_occ_half_reg;
  reg [           8*2-1:0] s2_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_first_reg     <= s1_first_reg;
    s2_last_reg      <= s1_last_reg;
    s2_occ_first_reg <= (s1_stream_reg == first_stream);
    s2_tag_reg       <= s1_tag_reg;
    s2_stream_reg    <= s1_stream_reg;
    s2_exp_reg       <= s1_exp_reg;
    s2_half_reg      <= beat_half;
    s2_double_reg    <= beat_double;
    s2_data_reg      <= s1_data_reg;
    s2_diff_reg      <= diff;
    s2_magnitude_reg <= magnitude;
    s2_sub_bank_reg  <= sub_bank;
    s2_seq_len_reg   <= seq_len;
    s2_fdm_count_reg <= fdm_count;
    s2_base_reg      <= occ_base;
    s2_occ_half_reg  <= occ_half;
    for (f = 0; f < 8; f = f + 1) begin
      s2_offset_reg[f*2+:2] <= occ_bins[f*BW+:2];
    end
  end

  // kept bins, lowest occasion first
  reg [            3:0] kept;
  reg [4*`IPR_FO_W-1:0] kept_occ;
  reg [     4*DIFW-1:0] kept_index;
  reg [        4*8-1:0] lane_match;
  reg [       DIFW-1:0] d;
  reg                   hit;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      kept[q] = 1'b0;
      kept_occ[q*3+:3] = 3'd0;
      kept_index[q*DIFW+:DIFW] = {DIFW{1'b0}};
      lane_match[q*8+:8] = 8'd0;
      for (f = 7; f >= 0; f = f - 1) begin
        d = s2_diff_reg[(q*8+f)*DIFW+:DIFW];
        hit = s2_valid_reg && !d[DIFW-1] && (d < {{(DIFW - 11) {1'b0}}, s2_seq_len_reg})
                    && (f < s2_fdm_count_reg);
        if (hit) begin
          kept[q] = 1'b1;
          kept_occ[q*3+:3] = f[2:0];
          kept_index[q*DIFW+:DIFW] = d;
          lane_match[q*8+:8] = 8'd1 << f;
        end
      end
    end
  end

  // stage 3
  reg                     s3_valid_reg;
  reg                     s3_last_reg;
  reg                     s3_occ_first_reg;
  reg [           TW-1:0] s3_tag_reg;
  reg [`IPR_STREAM_W-1:0] s3_stream_reg;
  reg [   `IPR_EXP_W-1:0] s3_exp_reg;
  reg                     s3_half_reg;
  reg                     s3_double_reg;
  reg [         8*DW-1:0] s3_data_reg;
  reg [              3:0] s3_kept_reg;
  reg [     4*ADDR_W-1:0] s3_addr_reg;
  reg [              3:0] s3_lane_half_reg;
  reg [          4*2-1:0] s3_sub_bank_reg;
  reg [       8*MAGW-1:0] s3_or_reg;

  reg [     4*ADDR_W-1:0] lane_addr;
  reg [              3:0] lane_half;
  reg [    `IPR_FO_W-1:0] occ;
  reg                     carry;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      occ = kept_occ[q*3+:3];
      carry = ({1'b0, kept_index[q*DIFW+:2]} + {1'b0, s2_offset_reg[occ*2+:2]}) > 3'd3;
      lane_addr[q*ADDR_W+:ADDR_W] = s2_base_reg[occ*ADDR_W+:ADDR_W]
                + kept_index[q*DIFW+2+:ADDR_W] + {{(ADDR_W - 1) {1'b0}}, carry};
      lane_half[q] = s2_occ_half_reg[occ];
    end
  end

  // peak tracking per occasion
  reg [8*MAGW-1:0] or_next;
  always @(*) begin
    for (f = 0; f < 8; f = f + 1) begin
      or_next[f*MAGW+:MAGW] = s2_first_reg ? {MAGW{1'b0}} : s3_or_reg[f*MAGW+:MAGW];
      for (q = 0; q < 4; q = q + 1) begin
        if (lane_match[q*8+f]) begin
          or_next[f*MAGW+:MAGW] = or_next[f*MAGW+:MAGW] | s2_magnitude_reg[q*MAGW+:MAGW];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_last_reg      <= s2_last_reg;
    s3_occ_first_reg <= s2_occ_first_reg;
    s3_tag_reg       <= s2_tag_reg;
    s3_stream_reg    <= s2_stream_reg;
    s3_exp_reg       <= s2_exp_reg;
    s3_half_reg      <= s2_half_reg;
    s3_double_reg    <= s2_double_reg;
    s3_data_reg      <= s2_data_reg;
    s3_kept_reg      <= kept;
    s3_addr_reg      <= lane_addr;
    s3_lane_half_reg <= lane_half;
    s3_sub_bank_reg  <= s2_sub_bank_reg;
    if (s2_valid_reg) begin
      s3_or_reg <= or_next;
    end
  end

  // route lanes to sub-banks
  reg [         3:0] wr_en_next;
  reg [         3:0] wr_half_next;
  reg [4*ADDR_W-1:0] wr_addr_next;
  reg [  4*2*DW-1:0] wr_data_next;
  reg [         1:0] c;
  always @(*) begin
    wr_en_next   = 4'd0;
    wr_half_next = 4'd0;
    wr_addr_next = {4 * ADDR_W{1'b0}};
    wr_data_next = {4 * 2 * DW{1'b0}};
    for (q = 0; q < 4; q = q + 1) begin
      c = s3_sub_bank_reg[q*2+:2];
      if (s3_valid_reg && s3_kept_reg[q]) begin
        wr_en_next[c] = 1'b1;
        wr_half_next[c] = s3_lane_half_reg[q];
        wr_addr_next[c*ADDR_W+:ADDR_W] = s3_addr_reg[q*ADDR_W+:ADDR_W];
        wr_data_next[c*2*DW+:2*DW] = s3_data_reg[q*2*DW+:2*DW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_wr_en <= 4'd0;
    end else begin
      st_wr_en <= wr_en_next;
    end
  end

  always @(posedge clk) begin
    st_wr_half   <= wr_half_next;
    st_wr_stream <= s3_stream_reg;
    st_wr_addr   <= wr_addr_next;
    st_wr_data   <= wr_data_next;
  end

  // normalisation shift from the peak
  reg     [8*SHIFT_W-1:0] shift;
  reg     [  SHIFT_W-1:0] lead;
  integer                 b;
  always @(*) begin
    for (f = 0; f < 8; f = f + 1) begin
      lead = MAGW[SHIFT_W-1:0];
      for (b = 0; b < MAGW; b = b + 1) begin
        if (s3_or_reg[f*MAGW+b]) begin
          lead = MAGW[SHIFT_W-1:0] - 1'b1 - b[SHIFT_W-1:0];
        end
      end
      shift[f*SHIFT_W+:SHIFT_W] = lead;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sx_valid <= 1'b0;
    end else begin
      sx_valid <= s3_valid_reg && s3_last_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg && s3_last_reg) begin
      sx_tag    <= s3_tag_reg;
      sx_stream <= s3_stream_reg;
      sx_half   <= s3_half_reg;
      sx_double <= s3_double_reg;
      sx_first  <= s3_occ_first_reg;
      sx_shift  <= shift;
      sx_exp    <= s3_exp_reg;
    end
  end

endmodule
