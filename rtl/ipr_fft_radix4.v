`include "ipr_defs.vh"

module ipr_fft_radix4 #(
    parameter W     = 19,
    parameter TAG_W = 11
) (
    input  wire             clk,
    input  wire             advance,
    input  wire [TAG_W-1:0] position_mask,
    input  wire [  8*W-1:0] in_data,
    input  wire [TAG_W-1:0] in_tag,
    output wire [  8*W-1:0] out_data,
    output wire [TAG_W-1:0] out_tag
);

  localparam TW_W = `IPR_TWIDDLE_W;
  localparam TW_INDEX_W = `IPR_TWIDDLE_INDEX_W;
  localparam REV_W = 11;
  localparam CMUL_LAT = 4;
  localparam LAT = CMUL_LAT + 4;

  // twiddle exponents, f = br11(t) scaled to 8192 points
  wire [TAG_W-1:0] position = in_tag & position_mask;
  reg [REV_W-1:0] reversed;
  integer b;

  always @(*) begin
    reversed = {REV_W{1'b0}};
    for (b = 0; b < TAG_W && b < REV_W; b = b + 1) begin
      reversed[REV_W-1-b] = position[b];
    end
  end

  wire [TW_INDEX_W-1:0] index_one = {2'b00, reversed};
  wire [TW_INDEX_W-1:0] index_two = {1'b0, reversed, 1'b0};
  reg  [TW_INDEX_W-1:0] index_reg                          [1:3];
  reg  [       8*W-1:0] data_reg                           [0:1];

  always @(posedge clk) begin
    if (advance) begin
      index_reg[1] <= index_one;
      index_reg[2] <= index_two;
      index_reg[3] <= index_one + index_two;
      data_reg[0]  <= in_data;
    end
  end

  // table lookup
  reg [TW_W-1:0] cos_reg[1:3];
  reg [TW_W-1:0] sin_reg[1:3];

  genvar j;
  generate
    for (j = 1; j < 4; j = j + 1) begin : g_table
      wire [TW_W-1:0] tw_cos;
      wire [TW_W-1:0] tw_sin;

      ipr_fft_twiddle u_twiddle (
          .index (index_reg[j]),
          .tw_cos(tw_cos),
          .tw_sin(tw_sin)
      );

      always @(posedge clk) begin
        if (advance) begin
          cos_reg[j] <= tw_cos;
          sin_reg[j] <= tw_sin;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      data_reg[1] <= data_reg[0];
    end
  end

  // lane twiddles, lane 0 only waits
  wire [8*W-1:0] rotated;
  reg [2*W-1:0] lane0_reg[0:CMUL_LAT-1];
  integer d;

  always @(posedge clk) begin
    if (advance) begin
      lane0_reg[0] <= data_reg[1][2*W-1:0];
      for (d = 1; d < CMUL_LAT; d = d + 1) begin
        lane0_reg[d] <= lane0_reg[d-1];
      end
    end
  end

  assign rotated[2*W-1:0] = lane0_reg[CMUL_LAT-1];

  generate
    for (j = 1; j < 4; j = j + 1) begin : g_rotate
      ipr_fft_cmul #(
          .W   (W),
          .TW_W(TW_W)
      ) u_cmul (
          .clk   (clk),
          .enable(advance),
          .in_re (data_reg[1][2*j*W+:W]),
          .in_im (data_reg[1][(2*j+1)*W+:W]),
          .tw_cos(cos_reg[j]),
          .tw_sin(sin_reg[j]),
          .out_re(rotated[2*j*W+:W]),
          .out_im(rotated[(2*j+1)*W+:W])
      );
    end
  endgenerate

  // first layer: lanes 0/2 and 1/3
  wire [8*W-1:0] first;
  reg  [8*W-1:0] first_reg;

  ipr_fft_half_add #(
      .W(W)
  ) u_first_0 (
      .a(rotated[0*W+:2*W]),
      .b(rotated[4*W+:2*W]),
      .negate_b(1'b0),
      .rotate_b(1'b0),
      .result(first[0*W+:2*W])
  );
  ipr_fft_half_add #(
      .W(W)
  ) u_first_1 (
      .a(rotated[0*W+:2*W]),
      .b(rotated[4*W+:2*W]),
      .negate_b(1'b1),
      .rotate_b(1'b0),
      .result(first[2*W+:2*W])
  );
  ipr_fft_half_add #(
      .W(W)
  ) u_first_2 (
      .a(rotated[2*W+:2*W]),
      .b(rotated[6*W+:2*W]),
      .negate_b(1'b0),
      .rotate_b(1'b0),
      .result(first[4*W+:2*W])
  );
  ipr_fft_half_add #(
      .W(W)
  ) u_first_3 (
      .a(rotated[2*W+:2*W]),
      .b(rotated[6*W+:2*W]),
      .negate_b(1'b1),
      .rotate_b(1'b0),
      .result(first[6*W+:2*W])
  );

  always @(posedge clk) begin
    if (advance) begin
      first_reg <= first;
    end
  end

  // second layer, the odd outputs take -j times a3
  wire [8*W-1:0] second;
  reg  [8*W-1:0] second_reg;

  ipr_fft_half_add #(
      .W(W)
  ) u_second_0 (
      .a(first_reg[0*W+:2*W]),
      .b(first_reg[4*W+:2*W]),
      .negate_b(1'b0),
      .rotate_b(1'b0),
      .result(second[0*W+:2*W])
  );
  ipr_fft_half_add #(
      .W(W)
  ) u_second_1 (
      .a(first_reg[2*W+:2*W]),
      .b(first_reg[6*W+:2*W]),
      .negate_b(1'b0),
      .rotate_b(1'b1),
      .result(second[2*W+:2*W])
  );
  ipr_fft_half_add #(
      .W(W)
  ) u_second_2 (
      .a(first_reg[0*W+:2*W]),
      .b(first_reg[4*W+:2*W]),
      .negate_b(1'b1),
      .rotate_b(1'b0),
      .result(second[4*W+:2*W])
  );
  ipr_fft_half_add #(
      .W(W)
  ) u_second_3 (
      .a(first_reg[2*W+:2*W]),
      .b(first_reg[6*W+:2*W]),
      .negate_b(1'b1),
      .rotate_b(1'b1),
      .result(second[6*W+:2*W])
  );

  always @(posedge clk) begin
    if (advance) begin
      second_reg <= second;
    end
  end

  assign out_data = second_reg;

  // output position
  reg [TAG_W-1:0] tag_reg[0:LAT-1];
  integer t;

  always @(posedge clk) begin
    if (advance) begin
      tag_reg[0] <= in_tag;
      for (t = 1; t < LAT; t = t + 1) begin
        tag_reg[t] <= tag_reg[t-1];
      end
    end
  end

  assign out_tag = tag_reg[LAT-1];

endmodule
