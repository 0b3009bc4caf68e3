`include "ipr_defs.vh"

module ipr_fft_sdf_stage #(
    parameter W       = 19,
    parameter LOG2H   = 10,
    parameter TAG_W   = 11,
    parameter RAM_MIN = 32
) (
    input  wire             clk,
    // only the delay line in RAM takes the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             advance,
    input  wire             active,
    input  wire [  8*W-1:0] in_data,
    input  wire [TAG_W-1:0] in_tag,
    output wire [  8*W-1:0] out_data,
    output wire [TAG_W-1:0] out_tag
);

  localparam H = 1 << LOG2H;
  localparam TW_W = `IPR_TWIDDLE_W;
  localparam TW_INDEX_W = `IPR_TWIDDLE_INDEX_W;
  localparam LANES = 4;
  localparam LINE_W = 8 * W;
  localparam CMUL_LAT = 4;

  // position within the butterfly group
  wire              second_half = in_tag[LOG2H];
  wire [LINE_W-1:0] delayed;
  reg  [LINE_W-1:0] line_in;
  reg  [LINE_W-1:0] butterfly;

  // butterflies
  genvar j;
  generate
    for (j = 0; j < 2 * LANES; j = j + 1) begin : g_part
      wire [W-1:0] a = delayed[j*W+:W];
      wire [W-1:0] b = in_data[j*W+:W];

      // bit 0 is dropped by the halving
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  W:0] sum = {a[W-1], a} + {b[W-1], b} + 1'b1;
      wire [  W:0] diff = {a[W-1], a} - {b[W-1], b} + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(*) begin
        if (!active) begin
          butterfly[j*W+:W] = b;
          line_in[j*W+:W]   = b;
        end else if (second_half) begin
          butterfly[j*W+:W] = sum[W:1];
          line_in[j*W+:W]   = diff[W:1];
        end else begin
          butterfly[j*W+:W] = a;
          line_in[j*W+:W]   = b;
        end
      end
    end
  endgenerate

  // delay line of H words
  generate
    if (H >= RAM_MIN) begin : g_ram
      ipr_ram_line #(
          .LOG2H(LOG2H),
          .WIDTH(LINE_W)
      ) u_line (
          .clk     (clk),
          .rst_n   (rst_n),
          .advance (advance),
          .position(in_tag[LOG2H-1:0]),
          .wr_data (line_in),
          .rd_data (delayed)
      );
    end else begin : g_regs
      reg [LINE_W-1:0] line_reg[0:H-1];
      integer k;

      always @(posedge clk) begin
        if (advance) begin
          line_reg[0] <= line_in;
          for (k = 1; k < H; k = k + 1) begin
            line_reg[k] <= line_reg[k-1];
          end
        end
      end

      assign delayed = line_reg[H-1];
    end
  endgenerate

  // twiddle of the difference path
  wire [TW_INDEX_W-1:0] tw_index;
  wire [      TW_W-1:0] tw_cos;
  wire [      TW_W-1:0] tw_sin;

  generate
    if (LOG2H == 0) begin : g_unit
      assign tw_index = {TW_INDEX_W{1'b0}};
    end else begin : g_index
      wire [LOG2H-1:0] group_index = in_tag[LOG2H-1:0];
      assign tw_index = (active && !second_half) ?
                {1'b0, group_index, {(12 - LOG2H) {1'b0}}} : {TW_INDEX_W{1'b0}};
    end
  endgenerate

  ipr_fft_twiddle u_twiddle (
      .index (tw_index),
      .tw_cos(tw_cos),
      .tw_sin(tw_sin)
  );

  reg [LINE_W-1:0] butterfly_reg;
  reg [  TW_W-1:0] tw_cos_reg;
  reg [  TW_W-1:0] tw_sin_reg;

  always @(posedge clk) begin
    if (advance) begin
      butterfly_reg <= butterfly;
      tw_cos_reg    <= tw_cos;
      tw_sin_reg    <= tw_sin;
    end
  end

  // twiddle products
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      ipr_fft_cmul #(
          .W   (W),
          .TW_W(TW_W)
      ) u_cmul (
          .clk   (clk),
          .enable(advance),
          .in_re (butterfly_reg[2*j*W+:W]),
          .in_im (butterfly_reg[(2*j+1)*W+:W]),
          .tw_cos(tw_cos_reg),
          .tw_sin(tw_sin_reg),
          .out_re(out_data[2*j*W+:W]),
          .out_im(out_data[(2*j+1)*W+:W])
      );
    end
  endgenerate

  // position of the output word
  reg [TAG_W-1:0] tag_reg[0:CMUL_LAT];
  integer t;

  always @(posedge clk) begin
    if (advance) begin
      tag_reg[0] <= active ? in_tag - H[TAG_W-1:0] : in_tag;
      for (t = 1; t <= CMUL_LAT; t = t + 1) begin
        tag_reg[t] <= tag_reg[t-1];
      end
    end
  end

  assign out_tag = tag_reg[CMUL_LAT];

endmodule
