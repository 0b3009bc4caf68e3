`include "ipr_defs.vh"

module ipr_spec_store #(
    parameter DATA_W  = 2 * `IPR_FFT_OUT_W,
    parameter DEPTH   = 844,
    parameter ADDR_W  = 10,
    parameter NSTREAM = `IPR_NSTREAM
) (
    input wire clk,

    // writes, one port per sub-bank
    input wire [         3:0] wr_en,
    input wire [         3:0] wr_half,
    input wire [         2:0] wr_stream,
    input wire [4*ADDR_W-1:0] wr_addr,
    input wire [4*DATA_W-1:0] wr_data,

    // reads, one word of every sub-bank
    input  wire                rd_en,
    input  wire                rd_half,
    input  wire [         2:0] rd_stream,
    input  wire [  ADDR_W-1:0] rd_addr,
    output reg  [4*DATA_W-1:0] rd_data
);

  localparam NBANK = 2 * NSTREAM * 4;

  wire [NBANK*DATA_W-1:0] bank_rdata;
  reg                     rd_half_reg;
  reg  [             2:0] rd_stream_reg;
  reg                     rd_en_reg;

  genvar h, s, c;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      for (s = 0; s < NSTREAM; s = s + 1) begin : g_stream
        for (c = 0; c < 4; c = c + 1) begin : g_sub
          localparam BANK = (h * NSTREAM + s) * 4 + c;

          wire bank_we = wr_en[c] && (wr_half[c] == h) && (wr_stream == s);
          wire bank_re = rd_en && (rd_half == h) && (rd_stream == s);

          // a write wins over a read; the checker flags the collision
          ipr_ram_sp #(
              .DEPTH(DEPTH),
              .WIDTH(DATA_W),
              .SHAPE("2048x39")
          ) u_ram (
              .clk  (clk),
              .en   (bank_we || bank_re),
              .we   (bank_we),
              .addr (bank_we ? wr_addr[c*ADDR_W+:ADDR_W] : rd_addr),
              .wdata(wr_data[c*DATA_W+:DATA_W]),
              .rdata(bank_rdata[BANK*DATA_W+:DATA_W])
          );
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    rd_en_reg     <= rd_en;
    rd_half_reg   <= rd_half;
    rd_stream_reg <= rd_stream;
  end

  // output select
  always @(posedge clk) begin
    if (rd_en_reg) begin
      rd_data <= bank_rdata[{rd_half_reg, rd_stream_reg, 2'b00}*DATA_W+:4*DATA_W];
    end
  end

endmodule
