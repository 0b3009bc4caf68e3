module ipr_corr_cmul #(
    parameter DW      = 18,
    parameter RW      = 16,
    parameter SHIFT_W = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [   8*DW-1:0] in_elements,
    input  wire [SHIFT_W-1:0] in_shift,
    input  wire [   8*RW-1:0] in_root,
    output wire               out_valid,
    output wire [   8*DW-1:0] out_points
);

  // normalise to 16 bits
  reg     [8*RW-1:0] normalised;
  reg     [  DW-1:0] shifted;
  reg     [    DW:0] rounded;
  integer            k;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      shifted = in_elements[k*DW+:DW] << in_shift;
      rounded = ($signed({shifted[DW-1], shifted}) + 19'sd2) >>> 2;
      if ($signed(rounded) > $signed(19'sd32767)) begin
        normalised[k*RW+:RW] = 16'sd32767;
      end else if ($signed(rounded) < -$signed(19'sd32768)) begin
        normalised[k*RW+:RW] = -16'sd32768;
      end else begin
        normalised[k*RW+:RW] = rounded[RW-1:0];
      end
    end
  end

  reg            p4_valid_reg;
  reg [8*RW-1:0] p4_y_reg;
  reg [8*RW-1:0] p4_root_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg <= 1'b0;
    end else begin
      p4_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    p4_y_reg    <= normalised;
    p4_root_reg <= in_root;
  end

  // four products per element
  reg             p5_valid_reg;
  reg [16*32-1:0] p5_products_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p5_valid_reg <= 1'b0;
    end else begin
      p5_valid_reg <= p4_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      p5_products_reg[(4*k+0)*32+:32] <= $signed(
          p4_y_reg[2*k*RW+:RW]
      ) * $signed(
          p4_root_reg[2*k*RW+:RW]
      );
      p5_products_reg[(4*k+1)*32+:32] <= $signed(
          p4_y_reg[(2*k+1)*RW+:RW]
      ) * $signed(
          p4_root_reg[(2*k+1)*RW+:RW]
      );
      p5_products_reg[(4*k+2)*32+:32] <= $signed(
          p4_y_reg[(2*k+1)*RW+:RW]
      ) * $signed(
          p4_root_reg[2*k*RW+:RW]
      );
      p5_products_reg[(4*k+3)*32+:32] <= $signed(
          p4_y_reg[2*k*RW+:RW]
      ) * $signed(
          p4_root_reg[(2*k+1)*RW+:RW]
      );
    end
  end

  // y times conj(x)
  reg            p6_valid_reg;
  reg [8*33-1:0] p6_sums_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p6_valid_reg <= 1'b0;
    end else begin
      p6_valid_reg <= p5_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      p6_sums_reg[2*k*33+:33] <= {p5_products_reg[(4*k+0)*32+31], p5_products_reg[(4*k+0)*32+:32]}
                + {p5_products_reg[(4*k+1)*32+31], p5_products_reg[(4*k+1)*32+:32]};
      p6_sums_reg[(2*k+1)*33+:33] <= {p5_products_reg[(4*k+2)*32+31], p5_products_reg[(4*k+2)*32+:32]}
                - {p5_products_reg[(4*k+3)*32+31], p5_products_reg[(4*k+3)*32+:32]};
    end
  end

  // round to the transform width
  reg [8*DW-1:0] points;
  reg [    32:0] scaled;
  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      scaled = ($signed(p6_sums_reg[k*33+:33]) + 33'sd8192) >>> 14;
      if ($signed(scaled) > $signed(33'sd131071)) begin
        points[k*DW+:DW] = 18'sd131071;
      end else if ($signed(scaled) < -$signed(33'sd131072)) begin
        points[k*DW+:DW] = -18'sd131072;
      end else begin
        points[k*DW+:DW] = scaled[DW-1:0];
      end
    end
  end

  reg            p7_valid_reg;
  reg [8*DW-1:0] p7_points_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p7_valid_reg <= 1'b0;
    end else begin
      p7_valid_reg <= p6_valid_reg;
    end
  end

  always @(posedge clk) begin
    p7_points_reg <= points;
  end

  assign out_valid  = p7_valid_reg;
  assign out_points = p7_points_reg;


endmodule
