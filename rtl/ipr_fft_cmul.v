module ipr_fft_cmul #(
    parameter W    = 19,
    parameter TW_W = 17
) (
    input  wire            clk,
    input  wire            enable,
    input  wire [   W-1:0] in_re,
    input  wire [   W-1:0] in_im,
    input  wire [TW_W-1:0] tw_cos,
    input  wire [TW_W-1:0] tw_sin,
    output wire [   W-1:0] out_re,
    output wire [   W-1:0] out_im
);

  localparam FRAC = 15;
  localparam LOW_W = 8;
  localparam HIGH_W = W - LOW_W;
  localparam HP_W = HIGH_W + TW_W;
  localparam LP_W = LOW_W + 1 + TW_W;

  // Products and sums are kept modulo 2^(W+FRAC). The rounded result is
  // known to fit W bits, so the dropped high bits are only sign copies.
  localparam PROD_W = W + FRAC;

  // product order: re*cos, re*sin, im*cos, im*sin
  localparam NPROD = 4;

  wire [PROD_W-1:0] product[0:NPROD-1];

  genvar p;
  generate
    for (p = 0; p < NPROD; p = p + 1) begin : g_product
      wire        [     W-1:0] data = (p < 2) ? in_re : in_im;
      wire signed [  TW_W-1:0] coef = (p % 2 == 0) ? tw_cos : tw_sin;

      // The data word is split into a signed high part and an unsigned
      // low byte so that no multiplier exceeds the 16-bit class.
      wire signed [HIGH_W-1:0] data_high = data[W-1:LOW_W];
      wire signed [   LOW_W:0] data_low = {1'b0, data[LOW_W-1:0]};

      reg signed  [  HP_W-1:0] high_reg;
      reg signed  [  LP_W-1:0] low_reg;
      reg         [PROD_W-1:0] full_reg;

      always @(posedge clk) begin
        if (enable) begin
          high_reg <= data_high * coef;
          low_reg  <= data_low * coef;
        end
      end

      wire [PROD_W-1:0] high_ext = {{(PROD_W - HP_W) {high_reg[HP_W-1]}}, high_reg};
      wire [PROD_W-1:0] low_ext = {{(PROD_W - LP_W) {low_reg[LP_W-1]}}, low_reg};

      always @(posedge clk) begin
        if (enable) begin
          full_reg <= (high_ext << LOW_W) + low_ext;
        end
      end

      assign product[p] = full_reg;
    end
  endgenerate

  // complex sums
  localparam KEEP_W = PROD_W - FRAC + 1;

  // Bits below the rounding position only feed the carry into it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] sum_re = product[0] + product[3];
  wire [PROD_W-1:0] sum_im = product[2] - product[1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [KEEP_W-1:0] sum_re_reg;
  reg  [KEEP_W-1:0] sum_im_reg;

  always @(posedge clk) begin
    if (enable) begin
      sum_re_reg <= sum_re[PROD_W-1:FRAC-1];
      sum_im_reg <= sum_im[PROD_W-1:FRAC-1];
    end
  end

  // rounding
  reg [W-1:0] out_re_reg;
  reg [W-1:0] out_im_reg;

  always @(posedge clk) begin
    if (enable) begin
      out_re_reg <= sum_re_reg[KEEP_W-1:1] + {{(W - 1) {1'b0}}, sum_re_reg[0]};
      out_im_reg <= sum_im_reg[KEEP_W-1:1] + {{(W - 1) {1'b0}}, sum_im_reg[0]};
    end
  end

  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
