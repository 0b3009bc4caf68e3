`include "ipr_defs.vh"

module ipr_rg_modmul #(
    parameter LEN0  = 139,
    parameter LEN1  = 571,
    parameter LEN2  = 839,
    parameter LEN3  = 1151,
    parameter TAG_W = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      in_valid,
    input  wire [  `IPR_LCODE_W-1:0] in_lcode,
    input  wire [`IPR_RESIDUE_W-1:0] in_a,
    input  wire [`IPR_RESIDUE_W-1:0] in_b,
    input  wire [               1:0] in_add,
    input  wire [         TAG_W-1:0] in_tag,
    output wire                      out_valid,
    output wire [         TAG_W-1:0] out_tag,
    output wire [`IPR_RESIDUE_W-1:0] out_value
);

  localparam PROD_W = 22;
  localparam MU_W = 12;
  localparam QUOT_W = 24;

  function integer bit_length;
    input integer value;
    integer v;
    begin
      bit_length = 0;
      for (v = value; v > 0; v = v >> 1) begin
        bit_length = bit_length + 1;
      end
    end
  endfunction

  localparam N0 = bit_length(LEN0);
  localparam N1 = bit_length(LEN1);
  localparam N2 = bit_length(LEN2);
  localparam N3 = bit_length(LEN3);
  localparam MU0 = (1 << (2 * N0)) / LEN0;
  localparam MU1 = (1 << (2 * N1)) / LEN1;
  localparam MU2 = (1 << (2 * N2)) / LEN2;
  localparam MU3 = (1 << (2 * N3)) / LEN3;

  // valid and tag pipeline
  reg [             2:0] valid_reg;
  reg [       TAG_W-1:0] tag1_reg;
  reg [       TAG_W-1:0] tag2_reg;
  reg [       TAG_W-1:0] tag3_reg;
  reg [       TAG_W-1:0] tag4_reg;
  reg                    valid4_reg;
  reg [`IPR_LCODE_W-1:0] lcode1_reg;
  reg [`IPR_LCODE_W-1:0] lcode2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= 3'b000;
      valid4_reg <= 1'b0;
    end else begin
      valid_reg  <= {valid_reg[1:0], in_valid};
      valid4_reg <= valid_reg[2];
    end
  end

  always @(posedge clk) begin
    tag1_reg   <= in_tag;
    tag2_reg   <= tag1_reg;
    tag3_reg   <= tag2_reg;
    tag4_reg   <= tag3_reg;
    lcode1_reg <= in_lcode;
    lcode2_reg <= lcode1_reg;
  end

  // product with addend
  reg [PROD_W-1:0] x1_reg;

  always @(posedge clk) begin
    x1_reg <= in_a * in_b + {20'd0, in_add};
  end

  // barrett quotient estimate
  reg [PROD_W-1:0] x1_shifted;
  reg [  MU_W-1:0] mu1;
  reg [QUOT_W-1:0] t2_reg;
  reg [      12:0] x2_reg;

  always @(*) begin
    case (lcode1_reg)
      2'd0: begin
        x1_shifted = x1_reg >> (N0 - 1);
        mu1        = MU0[MU_W-1:0];
      end
      2'd1: begin
        x1_shifted = x1_reg >> (N1 - 1);
        mu1        = MU1[MU_W-1:0];
      end
      2'd2: begin
        x1_shifted = x1_reg >> (N2 - 1);
        mu1        = MU2[MU_W-1:0];
      end
      default: begin
        x1_shifted = x1_reg >> (N3 - 1);
        mu1        = MU3[MU_W-1:0];
      end
    endcase
  end

  always @(posedge clk) begin
    t2_reg <= x1_shifted[MU_W-1:0] * mu1;
    x2_reg <= x1_reg[12:0];
  end

  // multiple of the length
  reg [        QUOT_W-1:0] t2_shifted;
  reg [`IPR_SEQ_LEN_W-1:0] len2;
  reg [              12:0] t3_reg;
  reg [              12:0] x3_reg;
  reg [`IPR_SEQ_LEN_W-1:0] len3_reg;

  always @(*) begin
    case (lcode2_reg)
      2'd0: begin
        t2_shifted = t2_reg >> (N0 + 1);
        len2       = LEN0[10:0];
      end
      2'd1: begin
        t2_shifted = t2_reg >> (N1 + 1);
        len2       = LEN1[10:0];
      end
      2'd2: begin
        t2_shifted = t2_reg >> (N2 + 1);
        len2       = LEN2[10:0];
      end
      default: begin
        t2_shifted = t2_reg >> (N3 + 1);
        len2       = LEN3[10:0];
      end
    endcase
  end

  // only the low 13 bits of x - t*L are needed because the remainder is below 3L
  wire [23:0] t3_full = t2_shifted[MU_W:0] * len2;

  always @(posedge clk) begin
    t3_reg   <= t3_full[12:0];
    x3_reg   <= x2_reg;
    len3_reg <= len2;
  end

  // final correction
  wire [12:0] y0 = x3_reg - t3_reg;
  wire [13:0] y1 = {1'b0, y0} - {3'd0, len3_reg};
  wire [13:0] y2 = {1'b0, y0} - {2'd0, len3_reg, 1'b0};
  reg [`IPR_RESIDUE_W-1:0] value4_reg;

  always @(posedge clk) begin
    if (!y2[13]) begin
      value4_reg <= y2[10:0];
    end else if (!y1[13]) begin
      value4_reg <= y1[10:0];
    end else begin
      value4_reg <= y0[10:0];
    end
  end

  assign out_valid = valid4_reg;
  assign out_tag   = tag4_reg;
  assign out_value = value4_reg;

  // high bits of the wide products are zero by the barrett bounds
  wire unused_ok = &{1'b0, y1[12:11], y2[12:11], t3_full[23:13], x1_shifted[PROD_W-1:MU_W], t2_shifted[QUOT_W-1:MU_W+1]};

endmodule
