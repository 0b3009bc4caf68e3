`include "ipr_defs.vh"

module ipr_bx_mixer (
    input  wire                         clk,
    input  wire [`IPR_SINE_INDEX_W-1:0] phase_index,
    input  wire [      2*`IPR_IQ_W-1:0] in_data,
    output reg  [    2*`IPR_BX_W*2-1:0] out_data
);

  localparam SW = `IPR_SAMPLE_W;
  localparam PW = 2 * SW;
  localparam [PW-1:0] ROUND_HALF = 32'd16384;
  localparam signed [PW-SW:0] SAT_MAX = 17'sd32767;
  localparam signed [PW-SW:0] SAT_MIN = -17'sd32768;

  // table lookup
  wire       [            1:0] quadrant = phase_index[11:10];
  wire       [            9:0] offset = phase_index[9:0];
  wire       [            9:0] sin_addr = quadrant[0] ? ~offset : offset;
  wire       [            9:0] cos_addr = quadrant[0] ? offset : ~offset;
  wire       [`IPR_SINE_W-1:0] sin_mag;
  wire       [`IPR_SINE_W-1:0] cos_mag;

  reg        [`IPR_SINE_W-1:0] sin_mag_reg;
  reg        [`IPR_SINE_W-1:0] cos_mag_reg;
  reg                          sin_neg_reg;
  reg                          cos_neg_reg;
  reg signed [         SW-1:0] sin_reg;
  reg signed [         SW-1:0] cos_reg;
  reg        [2*`IPR_IQ_W-1:0] data1_reg;
  reg        [2*`IPR_IQ_W-1:0] data2_reg;

  reg signed [         PW-1:0] prod_reg                                  [0:7];
  reg signed [         PW-1:0] sum_reg                                   [0:3];

  ipr_bx_sine_rom u_sin (
      .addr (sin_addr),
      .value(sin_mag)
  );

  ipr_bx_sine_rom u_cos (
      .addr (cos_addr),
      .value(cos_mag)
  );

  always @(posedge clk) begin
    sin_mag_reg <= sin_mag;
    cos_mag_reg <= cos_mag;
    sin_neg_reg <= quadrant[1];
    cos_neg_reg <= quadrant[1] ^ quadrant[0];
    data1_reg   <= in_data;
  end

  // signs
  always @(posedge clk) begin
    sin_reg   <= sin_neg_reg ? -$signed({1'b0, sin_mag_reg}) : $signed({1'b0, sin_mag_reg});
    cos_reg   <= cos_neg_reg ? -$signed({1'b0, cos_mag_reg}) : $signed({1'b0, cos_mag_reg});
    data2_reg <= data1_reg;
  end

  // products and sums, yI = xI*c + xQ*s, yQ = xQ*c - xI*s
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      prod_reg[4*k+0] <= $signed(data2_reg[32*k+:SW]) * cos_reg;
      prod_reg[4*k+1] <= $signed(data2_reg[32*k+SW+:SW]) * sin_reg;
      prod_reg[4*k+2] <= $signed(data2_reg[32*k+SW+:SW]) * cos_reg;
      prod_reg[4*k+3] <= $signed(data2_reg[32*k+:SW]) * sin_reg;
    end
    for (k = 0; k < 2; k = k + 1) begin
      sum_reg[2*k+0] <= prod_reg[4*k+0] + prod_reg[4*k+1];
      sum_reg[2*k+1] <= prod_reg[4*k+2] - prod_reg[4*k+3];
    end
  end

  // round and saturate
  reg signed [ PW-1:0] rounded[0:3];
  reg signed [PW-SW:0] scaled [0:3];
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      rounded[k] = sum_reg[k] + $signed(ROUND_HALF);
      scaled[k]  = rounded[k][PW-1:SW-1];
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      if (scaled[k] > SAT_MAX) begin
        out_data[SW*k+:SW] <= SAT_MAX[SW-1:0];
      end else if (scaled[k] < SAT_MIN) begin
        out_data[SW*k+:SW] <= SAT_MIN[SW-1:0];
      end else begin
        out_data[SW*k+:SW] <= scaled[k][SW-1:0];
      end
    end
  end

endmodule
