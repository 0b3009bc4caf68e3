`include "ipr_defs.vh"

module ipr_fft (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        fin_valid,
    output wire                        fin_ready,
    input  wire [ 8*`IPR_FFT_IN_W-1:0] fin_data,
    input  wire                        fin_first,
    input  wire                        fin_last,
    input  wire [      `IPR_TAG_W-1:0] fin_tag,
    input  wire [   `IPR_STREAM_W-1:0] fin_stream,
    input  wire [ `IPR_FFT_LOG2_W-1:0] fin_log2n,
    input  wire [      `IPR_EXP_W-1:0] fin_exp,
    output wire                        fout_valid,
    output wire [8*`IPR_FFT_OUT_W-1:0] fout_data,
    output wire [    4*`IPR_BIN_W-1:0] fout_bin,
    output wire                        fout_first,
    output wire                        fout_last,
    output wire [      `IPR_TAG_W-1:0] fout_tag,
    output wire [   `IPR_STREAM_W-1:0] fout_stream,
    output wire [ `IPR_FFT_LOG2_W-1:0] fout_log2n,
    output wire [      `IPR_EXP_W-1:0] fout_exp
);

  localparam META_W = `IPR_TAG_W + `IPR_STREAM_W;

  wire [META_W-1:0] out_meta;

  ipr_fft_core #(
      .DATA_W   (`IPR_FFT_IN_W),
      .META_W   (META_W),
      .LOG2N_MIN(11),
      .LOG2N_MAX(13)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fin_valid),
      .in_ready  (fin_ready),
      .in_data   (fin_data),
      .in_first  (fin_first),
      .in_last   (fin_last),
      .in_log2n  (fin_log2n),
      .in_inverse(1'b0),
      .in_meta   ({fin_tag, fin_stream}),
      .in_exp    (fin_exp),
      .out_valid (fout_valid),
      .out_data  (fout_data),
      .out_index (fout_bin),
      .out_first (fout_first),
      .out_last  (fout_last),
      .out_log2n (fout_log2n),
      .out_meta  (out_meta),
      .out_exp   (fout_exp)
  );

  assign fout_tag    = out_meta[`IPR_STREAM_W+:`IPR_TAG_W];
  assign fout_stream = out_meta[`IPR_STREAM_W-1:0];

endmodule
