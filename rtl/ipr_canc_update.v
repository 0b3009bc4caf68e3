`include "ipr_defs.vh"

module ipr_canc_update #(
    parameter DW      = `IPR_FFT_OUT_W,
    parameter RW      = `IPR_ROOT_W,
    parameter WORD_W  = `IPR_OCC_WORDS_W,
    parameter SHIFT_W = `IPR_SHIFT_W,
    parameter ACC_W   = `IPR_CANC_ACC_W,
    parameter EST_W   = `IPR_CANC_EST_W
) (
    input wire clk,
    input wire rst_n,

    // occasion constants
    input wire [23:0] cfg_recip,
    input wire [ 3:0] cfg_len_bits,

    // store word and references, in the clock the read data returns
    input wire                     in_valid,
    input wire [       4*2*DW-1:0] in_data,
    input wire [         8*RW-1:0] in_ref_sub,
    input wire [         8*RW-1:0] in_ref_est,
    input wire [              1:0] in_quarter,
    input wire [              3:0] in_lanes,
    input wire                     in_first,
    input wire                     in_last,
    input wire                     in_sub,
    input wire                     in_est,
    input wire                     in_hit,
    input wire                     in_shift,
    input wire                     in_side,
    input wire [`IPR_STREAM_W-1:0] in_stream,
    input wire [       WORD_W-1:0] in_word,

    // residual words in sub-bank order, with the enables of the lanes of f
    output reg              res_valid,
    output reg              res_side,
    output reg [WORD_W-1:0] res_word,
    output reg [       3:0] res_en,
    output reg [4*2*DW-1:0] res_data,

    // fresh normalisation shift of the stream
    output reg               shift_valid,
    output reg [SHIFT_W-1:0] shift_value
);

  localparam LANES = 4;
  localparam SW = `IPR_STREAM_W;
  localparam HP_W = EST_W + RW;
  localparam S_W = HP_W + 1;
  localparam EP_W = DW + RW;
  localparam ES_W = EP_W + 1;
  localparam WS_W = ES_W + 2;

  integer               lane;

  // per-stream estimate of the slot that the next pass subtracts
  reg     [2*EST_W-1:0] est_reg    [0:`IPR_NSTREAM-1];

  // x1: lanes in bin order, estimate of the stream
  reg     [ 4*2*DW-1:0] group_data;
  reg     [        1:0] bank;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      bank = lane[1:0] + in_quarter;
      group_data[lane*2*DW+:2*DW] = in_data[bank*2*DW+:2*DW];
    end
  end

  reg               x1_valid_reg;
  reg [ 4*2*DW-1:0] x1_data_reg;
  reg [   8*RW-1:0] x1_ref_sub_reg;
  reg [   8*RW-1:0] x1_ref_est_reg;
  reg [2*EST_W-1:0] x1_est_reg;
  reg [        1:0] x1_quarter_reg;
  reg [        3:0] x1_lanes_reg;
  reg               x1_first_reg;
  reg               x1_last_reg;
  reg               x1_write_reg;
  reg               x1_est_pass_reg;
  reg               x1_hit_reg;
  reg               x1_shift_reg;
  reg               x1_side_reg;
  reg [     SW-1:0] x1_stream_reg;
  reg [ WORD_W-1:0] x1_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_reg <= 1'b0;
    end else begin
      x1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    x1_data_reg     <= group_data;
    x1_ref_sub_reg  <= in_ref_sub;
    x1_ref_est_reg  <= in_ref_est;
    x1_est_reg      <= in_sub ? est_reg[in_stream] : {2 * EST_W{1'b0}};
    x1_quarter_reg  <= in_quarter;
    x1_lanes_reg    <= in_lanes;
    x1_first_reg    <= in_first;
    x1_last_reg     <= in_last;
    x1_write_reg    <= in_sub;
    x1_est_pass_reg <= in_est;
    x1_hit_reg      <= in_hit;
    x1_shift_reg    <= in_shift;
    x1_side_reg     <= in_side;
    x1_stream_reg   <= in_stream;
    x1_word_reg     <= in_word;
  end

  // x2: h times the reference of the slot being subtracted
  reg                     x2_valid_reg;
  reg  [      4*2*DW-1:0] x2_data_reg;
  reg  [        8*RW-1:0] x2_ref_est_reg;
  reg  [LANES*4*HP_W-1:0] x2_product_reg;
  reg  [             1:0] x2_quarter_reg;
  reg  [             3:0] x2_lanes_reg;
  reg                     x2_first_reg;
  reg                     x2_last_reg;
  reg                     x2_write_reg;
  reg                     x2_est_pass_reg;
  reg                     x2_hit_reg;
  reg                     x2_shift_reg;
  reg                     x2_side_reg;
  reg  [          SW-1:0] x2_stream_reg;
  reg  [      WORD_W-1:0] x2_word_reg;

  wire [       EST_W-1:0] x1_est_i = x1_est_reg[EST_W-1:0];
  wire [       EST_W-1:0] x1_est_q = x1_est_reg[2*EST_W-1:EST_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      x2_valid_reg <= 1'b0;
    end else begin
      x2_valid_reg <= x1_valid_reg;
    end
  end

  always @(posedge clk) begin
    x2_data_reg     <= x1_data_reg;
    x2_ref_est_reg  <= x1_ref_est_reg;
    x2_quarter_reg  <= x1_quarter_reg;
    x2_lanes_reg    <= x1_lanes_reg;
    x2_first_reg    <= x1_first_reg;
    x2_last_reg     <= x1_last_reg;
    x2_write_reg    <= x1_write_reg;
    x2_est_pass_reg <= x1_est_pass_reg;
    x2_hit_reg      <= x1_hit_reg;
    x2_shift_reg    <= x1_shift_reg;
    x2_side_reg     <= x1_side_reg;
    x2_stream_reg   <= x1_stream_reg;
    x2_word_reg     <= x1_word_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      x2_product_reg[(4*lane+0)*HP_W+:HP_W] <= $signed(
          x1_est_i
      ) * $signed(
          x1_ref_sub_reg[2*lane*RW+:RW]
      );
      x2_product_reg[(4*lane+1)*HP_W+:HP_W] <= $signed(
          x1_est_q
      ) * $signed(
          x1_ref_sub_reg[(2*lane+1)*RW+:RW]
      );
      x2_product_reg[(4*lane+2)*HP_W+:HP_W] <= $signed(
          x1_est_i
      ) * $signed(
          x1_ref_sub_reg[(2*lane+1)*RW+:RW]
      );
      x2_product_reg[(4*lane+3)*HP_W+:HP_W] <= $signed(
          x1_est_q
      ) * $signed(
          x1_ref_sub_reg[2*lane*RW+:RW]
      );
    end
  end

  // x3: the estimated preamble, h times g
  reg                   x3_valid_reg;
  reg [     4*2*DW-1:0] x3_data_reg;
  reg [       8*RW-1:0] x3_ref_est_reg;
  reg [LANES*2*S_W-1:0] x3_sum_reg;
  reg [            1:0] x3_quarter_reg;
  reg [            3:0] x3_lanes_reg;
  reg                   x3_first_reg;
  reg                   x3_last_reg;
  reg                   x3_write_reg;
  reg                   x3_est_pass_reg;
  reg                   x3_hit_reg;
  reg                   x3_shift_reg;
  reg                   x3_side_reg;
  reg [         SW-1:0] x3_stream_reg;
  reg [     WORD_W-1:0] x3_word_reg;

  function [S_W-1:0] widen_hp;
    input [HP_W-1:0] value;
    begin
      widen_hp = {value[HP_W-1], value};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      x3_valid_reg <= 1'b0;
    end else begin
      x3_valid_reg <= x2_valid_reg;
    end
  end

  always @(posedge clk) begin
    x3_data_reg     <= x2_data_reg;
    x3_ref_est_reg  <= x2_ref_est_reg;
    x3_quarter_reg  <= x2_quarter_reg;
    x3_lanes_reg    <= x2_lanes_reg;
    x3_first_reg    <= x2_first_reg;
    x3_last_reg     <= x2_last_reg;
    x3_write_reg    <= x2_write_reg;
    x3_est_pass_reg <= x2_est_pass_reg;
    x3_hit_reg      <= x2_hit_reg;
    x3_shift_reg    <= x2_shift_reg;
    x3_side_reg     <= x2_side_reg;
    x3_stream_reg   <= x2_stream_reg;
    x3_word_reg     <= x2_word_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      x3_sum_reg[2*lane*S_W+:S_W] <= widen_hp(
          x2_product_reg[(4*lane+0)*HP_W+:HP_W]
      ) - widen_hp(
          x2_product_reg[(4*lane+1)*HP_W+:HP_W]
      );
      x3_sum_reg[(2*lane+1)*S_W+:S_W] <= widen_hp(
          x2_product_reg[(4*lane+2)*HP_W+:HP_W]
      ) + widen_hp(
          x2_product_reg[(4*lane+3)*HP_W+:HP_W]
      );
    end
  end

  // x4: subtraction, rounded by 17 bits, saturated to 18 bits
  localparam STEP_W = S_W - 17;
  localparam DIFF_W = STEP_W + 2;

  wire [2*LANES*DW-1:0] residual_next;
  wire [   2*LANES-1:0] rounding_unused;

  genvar part;
  generate
    for (part = 0; part < 2 * LANES; part = part + 1) begin : g_part
      wire [S_W-1:0] rounded = x3_sum_reg[part*S_W+:S_W] + (1 << 16);
      wire [STEP_W-1:0] step = rounded[S_W-1:17];
      wire [DW-1:0] word = x3_data_reg[part*DW+:DW];
      wire [DIFF_W-1:0] diff = {{(DIFF_W - DW) {word[DW-1]}}, word} -
          {{(DIFF_W - STEP_W) {step[STEP_W-1]}}, step};
      wire high = !diff[DIFF_W-1] && (diff[DIFF_W-2:DW-1] != {(DIFF_W - DW) {1'b0}});
      wire low = diff[DIFF_W-1] && (diff[DIFF_W-2:DW-1] != {(DIFF_W - DW) {1'b1}});

      assign residual_next[part*DW+:DW] = high ? {1'b0, {(DW - 1) {1'b1}}} :
          (low ? {1'b1, {(DW - 1) {1'b0}}} : diff[DW-1:0]);
      assign rounding_unused[part] = &{1'b0, rounded[16:0]};
    end
  endgenerate

  reg              x4_valid_reg;
  reg [4*2*DW-1:0] x4_data_reg;
  reg [  8*RW-1:0] x4_ref_est_reg;
  reg [       1:0] x4_quarter_reg;
  reg [       3:0] x4_lanes_reg;
  reg              x4_first_reg;
  reg              x4_last_reg;
  reg              x4_write_reg;
  reg              x4_est_pass_reg;
  reg              x4_hit_reg;
  reg              x4_shift_reg;
  reg              x4_side_reg;
  reg [    SW-1:0] x4_stream_reg;
  reg [WORD_W-1:0] x4_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x4_valid_reg <= 1'b0;
    end else begin
      x4_valid_reg <= x3_valid_reg;
    end
  end

  always @(posedge clk) begin
    x4_ref_est_reg  <= x3_ref_est_reg;
    x4_quarter_reg  <= x3_quarter_reg;
    x4_lanes_reg    <= x3_lanes_reg;
    x4_first_reg    <= x3_first_reg;
    x4_last_reg     <= x3_last_reg;
    x4_write_reg    <= x3_write_reg;
    x4_est_pass_reg <= x3_est_pass_reg;
    x4_hit_reg      <= x3_hit_reg;
    x4_shift_reg    <= x3_shift_reg;
    x4_side_reg     <= x3_side_reg;
    x4_stream_reg   <= x3_stream_reg;
    x4_word_reg     <= x3_word_reg;
    x4_data_reg     <= residual_next;
  end

  // x5: residual words in sub-bank order, to wait for the stream's banks
  reg [1:0] lane_of_bank;
  reg [3:0] bank_en;
  reg [4*2*DW-1:0] bank_data;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_of_bank = lane[1:0] - x4_quarter_reg;
      bank_en[lane] = x4_lanes_reg[lane_of_bank];
      bank_data[lane*2*DW+:2*DW] = x4_data_reg[lane_of_bank*2*DW+:2*DW];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= x4_valid_reg && x4_write_reg;
    end
  end

  always @(posedge clk) begin
    res_side <= x4_side_reg;
    res_word <= x4_word_reg;
    res_en   <= bank_en;
    res_data <= bank_data;
  end

  // residual magnitudes for the fresh shift
  reg [DW-2:0] magnitude_or;
  reg [DW-2:0] or_reg;
  reg [DW-1:0] residual;

  always @(*) begin
    magnitude_or = {(DW - 1) {1'b0}};
    for (lane = 0; lane < 2 * LANES; lane = lane + 1) begin
      residual = x4_data_reg[lane*DW+:DW];
      if (x4_lanes_reg[lane/2]) begin
        magnitude_or = magnitude_or | (residual[DW-1] ? ~residual[DW-2:0] : residual[DW-2:0]);
      end
    end
  end

  reg x5_shift_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x5_shift_done_reg <= 1'b0;
    end else begin
      x5_shift_done_reg <= x4_valid_reg && x4_shift_reg && x4_last_reg;
    end
  end

  always @(posedge clk) begin
    if (x4_valid_reg) begin
      or_reg <= x4_first_reg ? magnitude_or : (or_reg | magnitude_or);
    end
  end

  // x6: shift of the stream, 17 less the bit length of the OR
  reg     [SHIFT_W-1:0] bit_length;
  integer               b;

  always @(*) begin
    bit_length = {SHIFT_W{1'b0}};
    for (b = 0; b < DW - 1; b = b + 1) begin
      if (or_reg[b]) begin
        bit_length = b[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
    end else begin
      shift_valid <= x5_shift_done_reg;
    end
  end

  always @(posedge clk) begin
    shift_value <= (DW[SHIFT_W-1:0] - 1'b1) - bit_length;
  end

  // x5 to x7: correlation with the reference of the next slot
  reg                    x5_valid_reg;
  reg                    x5_first_reg;
  reg                    x5_last_reg;
  reg                    x5_est_pass_reg;
  reg                    x5_hit_reg;
  reg [          SW-1:0] x5_est_stream_reg;
  reg [LANES*4*EP_W-1:0] x5_product_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x5_valid_reg <= 1'b0;
    end else begin
      x5_valid_reg <= x4_valid_reg;
    end
  end

  always @(posedge clk) begin
    x5_first_reg      <= x4_first_reg;
    x5_last_reg       <= x4_last_reg;
    x5_est_pass_reg   <= x4_est_pass_reg;
    x5_hit_reg        <= x4_hit_reg;
    x5_est_stream_reg <= x4_stream_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      x5_product_reg[(4*lane+0)*EP_W+:EP_W] <= $signed(
          x4_data_reg[2*lane*DW+:DW]
      ) * $signed(
          x4_ref_est_reg[2*lane*RW+:RW]
      );
      x5_product_reg[(4*lane+1)*EP_W+:EP_W] <= $signed(
          x4_data_reg[(2*lane+1)*DW+:DW]
      ) * $signed(
          x4_ref_est_reg[(2*lane+1)*RW+:RW]
      );
      x5_product_reg[(4*lane+2)*EP_W+:EP_W] <= $signed(
          x4_data_reg[(2*lane+1)*DW+:DW]
      ) * $signed(
          x4_ref_est_reg[2*lane*RW+:RW]
      );
      x5_product_reg[(4*lane+3)*EP_W+:EP_W] <= $signed(
          x4_data_reg[2*lane*DW+:DW]
      ) * $signed(
          x4_ref_est_reg[(2*lane+1)*RW+:RW]
      );
    end
  end

  function [ES_W-1:0] widen_ep;
    input [EP_W-1:0] value;
    begin
      widen_ep = {value[EP_W-1], value};
    end
  endfunction

  reg                    x6_valid_reg;
  reg                    x6_first_reg;
  reg                    x6_last_reg;
  reg                    x6_est_pass_reg;
  reg                    x6_hit_reg;
  reg [          SW-1:0] x6_stream_reg;
  reg [LANES*2*ES_W-1:0] x6_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x6_valid_reg <= 1'b0;
    end else begin
      x6_valid_reg <= x5_valid_reg;
    end
  end

  always @(posedge clk) begin
    x6_first_reg    <= x5_first_reg;
    x6_last_reg     <= x5_last_reg;
    x6_est_pass_reg <= x5_est_pass_reg;
    x6_hit_reg      <= x5_hit_reg;
    x6_stream_reg   <= x5_est_stream_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      x6_sum_reg[2*lane*ES_W+:ES_W] <= widen_ep(
          x5_product_reg[(4*lane+0)*EP_W+:EP_W]
      ) + widen_ep(
          x5_product_reg[(4*lane+1)*EP_W+:EP_W]
      );
      x6_sum_reg[(2*lane+1)*ES_W+:ES_W] <= widen_ep(
          x5_product_reg[(4*lane+2)*EP_W+:EP_W]
      ) - widen_ep(
          x5_product_reg[(4*lane+3)*EP_W+:EP_W]
      );
    end
  end

  function [WS_W-1:0] widen_es;
    input [ES_W-1:0] value;
    begin
      widen_es = {{2{value[ES_W-1]}}, value};
    end
  endfunction

  reg            x7_valid_reg;
  reg            x7_first_reg;
  reg            x7_last_reg;
  reg            x7_est_pass_reg;
  reg            x7_hit_reg;
  reg [  SW-1:0] x7_stream_reg;
  reg [WS_W-1:0] x7_sum_i_reg;
  reg [WS_W-1:0] x7_sum_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x7_valid_reg <= 1'b0;
    end else begin
      x7_valid_reg <= x6_valid_reg;
    end
  end

  always @(posedge clk) begin
    x7_first_reg <= x6_first_reg;
    x7_last_reg <= x6_last_reg;
    x7_est_pass_reg <= x6_est_pass_reg;
    x7_hit_reg <= x6_hit_reg;
    x7_stream_reg <= x6_stream_reg;
    x7_sum_i_reg <= widen_es(
        x6_sum_reg[0*ES_W+:ES_W]
    ) + widen_es(
        x6_sum_reg[2*ES_W+:ES_W]
    ) + widen_es(
        x6_sum_reg[4*ES_W+:ES_W]
    ) + widen_es(
        x6_sum_reg[6*ES_W+:ES_W]
    );
    x7_sum_q_reg <= widen_es(
        x6_sum_reg[1*ES_W+:ES_W]
    ) + widen_es(
        x6_sum_reg[3*ES_W+:ES_W]
    ) + widen_es(
        x6_sum_reg[5*ES_W+:ES_W]
    ) + widen_es(
        x6_sum_reg[7*ES_W+:ES_W]
    );
  end

  // x8: running correlation of the stream
  reg              x8_valid_reg;
  reg              x8_last_reg;
  reg              x8_est_pass_reg;
  reg              x8_hit_reg;
  reg  [   SW-1:0] x8_stream_reg;
  reg  [ACC_W-1:0] acc_i_reg;
  reg  [ACC_W-1:0] acc_q_reg;

  wire [ACC_W-1:0] sum_i_wide = {{(ACC_W - WS_W) {x7_sum_i_reg[WS_W-1]}}, x7_sum_i_reg};
  wire [ACC_W-1:0] sum_q_wide = {{(ACC_W - WS_W) {x7_sum_q_reg[WS_W-1]}}, x7_sum_q_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      x8_valid_reg <= 1'b0;
    end else begin
      x8_valid_reg <= x7_valid_reg;
    end
  end

  always @(posedge clk) begin
    x8_last_reg     <= x7_last_reg;
    x8_est_pass_reg <= x7_est_pass_reg;
    x8_hit_reg      <= x7_hit_reg;
    x8_stream_reg   <= x7_stream_reg;
    if (x7_valid_reg) begin
      acc_i_reg <= x7_first_reg ? sum_i_wide : acc_i_reg + sum_i_wide;
      acc_q_reg <= x7_first_reg ? sum_q_wide : acc_q_reg + sum_q_wide;
    end
  end

  // channel estimate of the next slot, zero for an empty slot
  wire             est_start = x8_valid_reg && x8_last_reg && x8_est_pass_reg;
  wire             est_i_valid;
  wire             est_q_valid;
  wire [     SW:0] est_i_tag;
  wire [     SW:0] est_q_tag;
  wire [EST_W-1:0] est_i;
  wire [EST_W-1:0] est_q;

  ipr_canc_est #(
      .ACC_W(ACC_W),
      .EST_W(EST_W),
      .TAG_W(SW + 1)
  ) u_est_i (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_recip   (cfg_recip),
      .cfg_len_bits(cfg_len_bits),
      .in_valid    (est_start),
      .in_tag      ({x8_hit_reg, x8_stream_reg}),
      .in_corr     (acc_i_reg),
      .out_valid   (est_i_valid),
      .out_tag     (est_i_tag),
      .out_est     (est_i)
  );

  ipr_canc_est #(
      .ACC_W(ACC_W),
      .EST_W(EST_W),
      .TAG_W(SW + 1)
  ) u_est_q (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_recip   (cfg_recip),
      .cfg_len_bits(cfg_len_bits),
      .in_valid    (est_start),
      .in_tag      ({x8_hit_reg, x8_stream_reg}),
      .in_corr     (acc_q_reg),
      .out_valid   (est_q_valid),
      .out_tag     (est_q_tag),
      .out_est     (est_q)
  );

  always @(posedge clk) begin
    if (est_i_valid) begin
      est_reg[est_i_tag[SW-1:0]] <= est_i_tag[SW] ? {est_q, est_i} : {2 * EST_W{1'b0}};
    end
  end

  wire unused_ok = &{1'b0, est_q_valid, est_q_tag, rounding_unused};

endmodule
