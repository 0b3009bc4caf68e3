module ipr_ram_dp #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter BYTES = 0,
    parameter AW    = $clog2(DEPTH),
    parameter EN_W  = BYTES ? WIDTH / 8 : 1
) (
    input  wire             clk,
    // one enable a byte with BYTES set
    input  wire [ EN_W-1:0] wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  // bit write mask
  wire             wr_any = |wr_en;
  wire [WIDTH-1:0] wr_mask;
  genvar b;

  generate
    for (b = 0; b < WIDTH; b = b + 1) begin : g_mask
      if (BYTES) begin : g_byte
        assign wr_mask[b] = wr_en[b/8];
      end else begin : g_word
        assign wr_mask[b] = 1'b1;
      end
    end
  endgenerate

`ifdef IPR_MACROS
  // fakeregfile tiles for arrays over 4,096 bits, flops below
  localparam BITS = DEPTH * WIDTH;
  localparam MD = (DEPTH > 64) ? 128 : 64;
  localparam MW = 64;
  localparam MA = (DEPTH > 64) ? 7 : 6;
  localparam NDT = (DEPTH + MD - 1) / MD;
  localparam NWT = (WIDTH + MW - 1) / MW;
  localparam TSEL_W = (NDT > 1) ? $clog2(NDT) : 1;

  generate
    if (BITS <= 4096) begin : g_flops
      // a read of the address written in the same cycle returns the old word
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_any) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      wire [NWT*MW-1:0] wide_wdata = {{(NWT * MW - WIDTH) {1'b0}}, wr_data};
      wire [NWT*MW-1:0] wide_wmask = {{(NWT * MW - WIDTH) {1'b0}}, wr_mask};
      // padded to a power of two of tiles so that no select passes the end
      wire [(1<<TSEL_W)*NWT*MW-1:0] tile_rdata;
      wire [TSEL_W-1:0] wsel;
      wire [TSEL_W-1:0] rsel;
      reg [TSEL_W-1:0] rsel_reg;
      wire [MA-1:0] tile_waddr;
      wire [MA-1:0] tile_raddr;
      genvar d, w;

      if (AW < MA) begin : g_narrow
        assign tile_waddr = {{(MA - AW) {1'b0}}, wr_addr};
        assign tile_raddr = {{(MA - AW) {1'b0}}, rd_addr};
      end else begin : g_full
        assign tile_waddr = wr_addr[MA-1:0];
        assign tile_raddr = rd_addr[MA-1:0];
      end

      if (NDT > 1) begin : g_sel
        assign wsel = wr_addr[AW-1:MA];
        assign rsel = rd_addr[AW-1:MA];
      end else begin : g_nosel
        assign wsel = 1'b0;
        assign rsel = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rsel_reg <= rsel;
        end
      end

      for (d = 0; d < NDT; d = d + 1) begin : g_depth
        for (w = 0; w < NWT; w = w + 1) begin : g_width
          if (MD == 128) begin : g_128
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_any && (wsel == d)),
                .waddr_in (tile_waddr),
                .wdata_in (wide_wdata[w*MW+:MW]),
                .wmask_in (wide_wmask[w*MW+:MW]),
                .rclk     (clk),
                .ren_in   (rd_en && (rsel == d)),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end else begin : g_64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_any && (wsel == d)),
                .waddr_in (tile_waddr),
                .wdata_in (wide_wdata[w*MW+:MW]),
                .wmask_in (wide_wmask[w*MW+:MW]),
                .rclk     (clk),
                .ren_in   (rd_en && (rsel == d)),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end
        end
      end

      if (NDT < (1 << TSEL_W)) begin : g_pad
        assign tile_rdata[(1<<TSEL_W)*NWT*MW-1:NDT*NWT*MW] = {((1 << TSEL_W) - NDT) * NWT * MW{1'b0}};
      end

      assign rd_data = tile_rdata[rsel_reg*NWT*MW+:WIDTH];
    end
  endgenerate
`else
  // The model holds every word that the address can name, so that a read
  // never passes the end of the array. Accesses at or above DEPTH are flagged
  // by the wrapper's checker. A read of the address written in the same cycle
  // returns the old word.
  localparam MODEL_DEPTH = 1 << AW;

  reg [WIDTH-1:0] mem[0:MODEL_DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_any) begin
      mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;
`endif

endmodule
