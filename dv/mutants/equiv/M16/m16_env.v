`include "ipr_defs.vh"

module m16_env #(
    parameter TW  = `IPR_TAG_W,
    parameter CXW = `IPR_CX_W,
    parameter DW  = `IPR_FFT_OUT_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    fout_valid,
    input  wire [        8*DW-1:0] fout_data,
    input  wire [4*`IPR_BIN_W-1:0] fout_bin,
    input  wire                    fout_first,
    input  wire                    fout_last,
    input  wire [          TW-1:0] fout_tag,
    input  wire [             2:0] fout_stream,
    input  wire [             3:0] fout_log2n,
    input  wire [  `IPR_EXP_W-1:0] fout_exp,
    output wire [          TW-1:0] sc_rd_tag,
    input  wire [         CXW-1:0] hdr_in,
    output wire [             3:0] st_wr_en,
    output wire [             3:0] st_wr_half,
    output wire [             2:0] st_wr_stream,
    output wire [            39:0] st_wr_addr,
    output wire [        4*2*DW-1:0] st_wr_data,
    output wire                    sx_valid,
    output wire [          TW-1:0] sx_tag,
    output wire [             2:0] sx_stream,
    output wire                    sx_half,
    output wire                    sx_double,
    output wire                    sx_first,
    output wire [            39:0] sx_shift,
    output wire [  `IPR_EXP_W-1:0] sx_exp,
    input  wire                    rel_valid,
    input  wire                    rel_half,
    input  wire                    rel_double
);

  // the header returns one cycle after its tag
  reg [CXW-1:0] hdr_reg;

  always @(posedge clk) hdr_reg <= hdr_in;

  // the first beat after a reset is the first beat of the lowest stream of
  // its occasion: the beat is marked first and the lower streams are taken
  // out of the mask of the header that meets it
  reg seen_reg;
  reg lead_reg;
  reg [2:0] lead_stream_reg;
  wire lead = fout_valid && !seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
      lead_reg <= 1'b0;
    end else begin
      if (fout_valid) seen_reg <= 1'b1;
      lead_reg <= lead;
    end
    lead_stream_reg <= fout_stream;
  end

  wire [7:0] upper = 8'hff << lead_stream_reg;
  wire [7:0] lead_mask = (hdr_reg[`IPR_CX_SMASK] & upper) | (8'd1 << lead_stream_reg);
  reg [CXW-1:0] hdr;

  always @(*) begin
    hdr = hdr_reg;
    if (lead_reg) hdr[`IPR_CX_SMASK] = lead_mask;
  end

  ipr_sc_extract dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fout_valid  (fout_valid),
      .fout_data   (fout_data),
      .fout_bin    (fout_bin),
      .fout_first  (fout_first || lead),
      .fout_last   (fout_last),
      .fout_tag    (fout_tag),
      .fout_stream (fout_stream),
      .fout_log2n  (fout_log2n),
      .fout_exp    (fout_exp),
      .sc_rd_tag   (sc_rd_tag),
      .sc_rd_hdr   (hdr),
      .st_wr_en    (st_wr_en),
      .st_wr_half  (st_wr_half),
      .st_wr_stream(st_wr_stream),
      .st_wr_addr  (st_wr_addr),
      .st_wr_data  (st_wr_data),
      .sx_valid    (sx_valid),
      .sx_tag      (sx_tag),
      .sx_stream   (sx_stream),
      .sx_half     (sx_half),
      .sx_double   (sx_double),
      .sx_first    (sx_first),
      .sx_shift    (sx_shift),
      .sx_exp      (sx_exp),
      .rel_valid   (rel_valid),
      .rel_half    (rel_half),
      .rel_double  (rel_double)
  );

endmodule
