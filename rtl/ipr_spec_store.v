`include "ipr_defs.vh"

module ipr_spec_store #(
    parameter DATA_W  = 2 * `IPR_FFT_OUT_W,
    parameter DEPTH   = 844,
    parameter ADDR_W  = `IPR_SPEC_ADDR_W,
    parameter NSTREAM = `IPR_NSTREAM
) (
    input wire clk,
    input wire rst_n,

    // extraction writes, one port per sub-bank
    input wire [              3:0] wr_en,
    input wire [              3:0] wr_half,
    input wire [`IPR_STREAM_W-1:0] wr_stream,
    input wire [     4*ADDR_W-1:0] wr_addr,
    input wire [     4*DATA_W-1:0] wr_data,

    // canceller writes, one half and stream, one port per sub-bank
    input wire [              3:0] cx_wr_en,
    input wire                     cx_wr_half,
    input wire [`IPR_STREAM_W-1:0] cx_wr_stream,
    input wire [     4*ADDR_W-1:0] cx_wr_addr,
    input wire [     4*DATA_W-1:0] cx_wr_data,

    // reads, one word of every sub-bank, five clocks later
    input  wire                     rd_en,
    input  wire                     rd_half,
    input  wire [`IPR_STREAM_W-1:0] rd_stream,
    input  wire [       ADDR_W-1:0] rd_addr,
    output reg  [     4*DATA_W-1:0] rd_data
);

  localparam NSUB = 4;
  localparam GROUP_STREAMS = 4;
  localparam NBLOCK = NSTREAM / GROUP_STREAMS;
  localparam NGROUP = 2 * NBLOCK * NSUB;

  // port stage
  reg [         NSUB-1:0] wr_en_reg;
  reg [         NSUB-1:0] wr_half_reg;
  reg [`IPR_STREAM_W-1:0] wr_stream_reg;
  reg [  NSUB*ADDR_W-1:0] wr_addr_reg;
  reg [  NSUB*DATA_W-1:0] wr_data_reg;
  reg [         NSUB-1:0] cx_wr_en_reg;
  reg                     cx_wr_half_reg;
  reg [`IPR_STREAM_W-1:0] cx_wr_stream_reg;
  reg [  NSUB*ADDR_W-1:0] cx_wr_addr_reg;
  reg [  NSUB*DATA_W-1:0] cx_wr_data_reg;
  reg                     rd_en_reg;
  reg                     rd_half_reg;
  reg [`IPR_STREAM_W-1:0] rd_stream_reg;
  reg [       ADDR_W-1:0] rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg    <= {NSUB{1'b0}};
      cx_wr_en_reg <= {NSUB{1'b0}};
      rd_en_reg    <= 1'b0;
    end else begin
      wr_en_reg    <= wr_en;
      cx_wr_en_reg <= cx_wr_en;
      rd_en_reg    <= rd_en;
    end
  end

  always @(posedge clk) begin
    wr_half_reg      <= wr_half;
    wr_stream_reg    <= wr_stream;
    wr_addr_reg      <= wr_addr;
    wr_data_reg      <= wr_data;
    cx_wr_half_reg   <= cx_wr_half;
    cx_wr_stream_reg <= cx_wr_stream;
    cx_wr_addr_reg   <= cx_wr_addr;
    cx_wr_data_reg   <= cx_wr_data;
    rd_half_reg      <= rd_half;
    rd_stream_reg    <= rd_stream;
    rd_addr_reg      <= rd_addr;
  end

  // Every access takes the same two request stages to its bank, so the banks
  // see writes and reads in port order. A group is four streams of one half
  // and one sub-bank, and keeps its own request, write data and read data
  // registers next to its banks.
  wire [NGROUP*DATA_W-1:0] group_rdata;
  wire [       NGROUP-1:0] group_hit;

  genvar h, b, c, i;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      for (b = 0; b < NBLOCK; b = b + 1) begin : g_block
        for (c = 0; c < NSUB; c = c + 1) begin : g_sub
          localparam GROUP = (h * NBLOCK + b) * NSUB + c;
          localparam [0:0] HALF = h;
          localparam [0:0] BLOCK = b;

          reg     [              DATA_W-1:0] wdata_reg;
          wire    [GROUP_STREAMS*DATA_W-1:0] bank_rdata;
          wire    [       GROUP_STREAMS-1:0] bank_hit;
          reg     [              DATA_W-1:0] selected;
          reg     [              DATA_W-1:0] rdata_reg;
          reg                                hit_reg;
          wire                               group_write;
          wire                               group_cx_write;
          integer                            k;

          // The group has one write data register. A canceller write that
          // meets an extraction write in the group is dropped, because the
          // extraction cannot wait; the schedule keeps them in different
          // halves, and the checker flags a meeting.
          assign group_write = wr_en_reg[c] && (wr_half_reg[c] == HALF)
                && (wr_stream_reg[2] == BLOCK);
          assign group_cx_write = cx_wr_en_reg[c] && (cx_wr_half_reg == HALF)
                && (cx_wr_stream_reg[2] == BLOCK) && !group_write;

          // bank stage, write data
          always @(posedge clk) begin
            wdata_reg <= group_write ? wr_data_reg[c*DATA_W+:DATA_W]
                : cx_wr_data_reg[c*DATA_W+:DATA_W];
          end

          for (i = 0; i < GROUP_STREAMS; i = i + 1) begin : g_bank
            localparam [2:0] STREAM = b * GROUP_STREAMS + i;

            wire ex_write = group_write && (wr_stream_reg == STREAM);
            wire cx_write = group_cx_write && (cx_wr_stream_reg == STREAM);
            wire write = ex_write || cx_write;
            wire read = rd_en_reg && (rd_half_reg == HALF) && (rd_stream_reg == STREAM);

            reg en_reg;
            reg we_reg;
            reg [ADDR_W-1:0] addr_reg;
            reg read_reg;

            // bank stage, request; a write wins over a read, and the checker
            // flags the collision
            always @(posedge clk) begin
              if (!rst_n) begin
                en_reg   <= 1'b0;
                we_reg   <= 1'b0;
                read_reg <= 1'b0;
              end else begin
                en_reg   <= write || read;
                we_reg   <= write;
                read_reg <= en_reg && !we_reg;
              end
            end

            always @(posedge clk) begin
              if (ex_write) begin
                addr_reg <= wr_addr_reg[c*ADDR_W+:ADDR_W];
              end else if (cx_write) begin
                addr_reg <= cx_wr_addr_reg[c*ADDR_W+:ADDR_W];
              end else begin
                addr_reg <= rd_addr_reg;
              end
            end

            ipr_ram_sp #(
                .DEPTH(DEPTH),
                .WIDTH(DATA_W),
                .SHAPE("2048x39")
            ) u_ram (
                .clk  (clk),
                .en   (en_reg),
                .we   (we_reg),
                .addr (addr_reg),
                .wdata(wdata_reg),
                .rdata(bank_rdata[i*DATA_W+:DATA_W])
            );

            assign bank_hit[i] = read_reg;
          end

          // group stage, the word of the bank that was read
          always @(*) begin
            selected = {DATA_W{1'b0}};
            for (k = 0; k < GROUP_STREAMS; k = k + 1) begin
              if (bank_hit[k]) begin
                selected = selected | bank_rdata[k*DATA_W+:DATA_W];
              end
            end
          end

          always @(posedge clk) begin
            if (!rst_n) begin
              hit_reg <= 1'b0;
            end else begin
              hit_reg <= |bank_hit;
            end
          end

          always @(posedge clk) begin
            rdata_reg <= selected;
          end

          assign group_rdata[GROUP*DATA_W+:DATA_W] = rdata_reg;
          assign group_hit[GROUP] = hit_reg;
        end
      end
    end
  endgenerate

  // output stage, one group of each sub-bank holds the word
  reg     [NSUB*DATA_W-1:0] column_data;
  reg     [       NSUB-1:0] column_hit;
  integer                   g;
  integer                   s;

  always @(*) begin
    column_data = {NSUB * DATA_W{1'b0}};
    column_hit  = {NSUB{1'b0}};
    for (g = 0; g < 2 * NBLOCK; g = g + 1) begin
      for (s = 0; s < NSUB; s = s + 1) begin
        if (group_hit[g*NSUB+s]) begin
          column_data[s*DATA_W+:DATA_W] = column_data[s*DATA_W+:DATA_W] |
              group_rdata[(g*NSUB+s)*DATA_W+:DATA_W];
        end
        column_hit[s] = column_hit[s] | group_hit[g*NSUB+s];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < NSUB; s = s + 1) begin
      if (column_hit[s]) begin
        rd_data[s*DATA_W+:DATA_W] <= column_data[s*DATA_W+:DATA_W];
      end
    end
  end

endmodule
