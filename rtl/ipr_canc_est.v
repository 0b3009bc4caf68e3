`include "ipr_defs.vh"

module ipr_canc_est #(
    parameter ACC_W = `IPR_CANC_ACC_W,
    parameter EST_W = `IPR_CANC_EST_W,
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,

    // occasion constants
    input wire [23:0] cfg_recip,
    input wire [ 3:0] cfg_len_bits,

    input wire             in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [ACC_W-1:0] in_corr,

    output reg             out_valid,
    output reg [TAG_W-1:0] out_tag,
    output reg [EST_W-1:0] out_est
);

  localparam PROD_W = ACC_W + 24;
  localparam HI_W = ACC_W - 32;

  // e1: partial products of 16 x 12 bits
  reg              e1_valid_reg;
  reg  [TAG_W-1:0] e1_tag_reg;
  reg  [     27:0] e1_p00_reg;
  reg  [     27:0] e1_p01_reg;
  reg  [     27:0] e1_p10_reg;
  reg  [     27:0] e1_p11_reg;
  reg  [HI_W+11:0] e1_p20_reg;
  reg  [HI_W+11:0] e1_p21_reg;

  wire [     15:0] corr_lo = in_corr[15:0];
  wire [     15:0] corr_mid = in_corr[31:16];
  wire [ HI_W-1:0] corr_hi = in_corr[ACC_W-1:32];
  wire [     11:0] recip_lo = cfg_recip[11:0];
  wire [     11:0] recip_hi = cfg_recip[23:12];

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    e1_tag_reg <= in_tag;
    e1_p00_reg <= corr_lo * recip_lo;
    e1_p01_reg <= corr_lo * recip_hi;
    e1_p10_reg <= corr_mid * recip_lo;
    e1_p11_reg <= corr_mid * recip_hi;
    e1_p20_reg <= $signed(corr_hi) * $signed({1'b0, recip_lo});
    e1_p21_reg <= $signed(corr_hi) * $signed({1'b0, recip_hi});
  end

  // e2: one sum per part of the correlation
  reg             e2_valid_reg;
  reg [TAG_W-1:0] e2_tag_reg;
  reg [     40:0] e2_lo_reg;
  reg [     40:0] e2_mid_reg;
  reg [HI_W+23:0] e2_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e2_tag_reg <= e1_tag_reg;
    e2_lo_reg  <= {13'd0, e1_p00_reg} + {1'b0, e1_p01_reg, 12'd0};
    e2_mid_reg <= {13'd0, e1_p10_reg} + {1'b0, e1_p11_reg, 12'd0};
    e2_hi_reg  <= {{12{e1_p20_reg[HI_W+11]}}, e1_p20_reg} + {e1_p21_reg, 12'd0};
  end

  // e3: unsigned low part
  reg             e3_valid_reg;
  reg [TAG_W-1:0] e3_tag_reg;
  reg [     57:0] e3_low_reg;
  reg [HI_W+23:0] e3_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
    end
  end

  always @(posedge clk) begin
    e3_tag_reg <= e2_tag_reg;
    e3_low_reg <= {17'd0, e2_lo_reg} + {1'b0, e2_mid_reg, 16'd0};
    e3_hi_reg  <= e2_hi_reg;
  end

  // e4: signed product of 70 bits
  reg              e4_valid_reg;
  reg [ TAG_W-1:0] e4_tag_reg;
  reg [PROD_W-1:0] e4_product_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e4_valid_reg <= 1'b0;
    end else begin
      e4_valid_reg <= e3_valid_reg;
    end
  end

  always @(posedge clk) begin
    e4_tag_reg <= e3_tag_reg;
    e4_product_reg <= {{(PROD_W - 58) {1'b0}}, e3_low_reg} + {e3_hi_reg, 32'd0};
  end

  // e5: rounding add, half up
  wire [       5:0] est_shift = {2'b00, cfg_len_bits} + 6'd36;
  wire [PROD_W-1:0] est_round = {{(PROD_W - 1) {1'b0}}, 1'b1} << (est_shift - 6'd1);

  reg               e5_valid_reg;
  reg  [ TAG_W-1:0] e5_tag_reg;
  reg  [PROD_W-1:0] e5_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e5_valid_reg <= 1'b0;
    end else begin
      e5_valid_reg <= e4_valid_reg;
    end
  end

  always @(posedge clk) begin
    e5_tag_reg <= e4_tag_reg;
    e5_sum_reg <= e4_product_reg + est_round;
  end

  // e6: arithmetic shift and saturation
  wire [PROD_W-1:0] shifted = $signed(e5_sum_reg) >>> est_shift;
  wire [PROD_W-EST_W:0] top = shifted[PROD_W-1:EST_W-1];
  wire in_range = (&top) || !(|top);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= e5_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_tag <= e5_tag_reg;
    if (in_range) begin
      out_est <= shifted[EST_W-1:0];
    end else if (shifted[PROD_W-1]) begin
      out_est <= {1'b1, {(EST_W - 1) {1'b0}}};
    end else begin
      out_est <= {1'b0, {(EST_W - 1) {1'b1}}};
    end
  end

endmodule
