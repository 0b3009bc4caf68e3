module ipr_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef IPR_MACROS
  // fakeram tiles for arrays over 4,096 bits, flops below
  localparam BITS = DEPTH * WIDTH;
  // 256-deep tiles up to 1,024 words, where they take less area than the
  // 2,048-deep macro
  localparam DEEP = (DEPTH > 1024);
  localparam MD = DEEP ? 2048 : 256;
  localparam MW = DEEP ? 39 : 32;
  localparam MA = DEEP ? 11 : 8;
  localparam NDT = (DEPTH + MD - 1) / MD;
  localparam NWT = (WIDTH + MW - 1) / MW;
  localparam TSEL_W = (NDT > 1) ? $clog2(NDT) : 1;

  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [NWT*MW-1:0] wide_wdata = {{(NWT * MW - WIDTH) {1'b0}}, wdata};
      // padded to a power of two of tiles so that no select passes the end
      wire [(1<<TSEL_W)*NWT*MW-1:0] tile_rdata;
      wire [MA-1:0] tile_addr = addr[((AW<MA)?AW : MA)-1:0];
      reg [TSEL_W-1:0] tsel_reg;
      wire [TSEL_W-1:0] tsel;
      genvar d, w;

      if (NDT > 1) begin : g_sel
        assign tsel = addr[AW-1:MA];
      end else begin : g_nosel
        assign tsel = 1'b0;
      end

      always @(posedge clk) begin
        if (en && !we) begin
          tsel_reg <= tsel;
        end
      end

      for (d = 0; d < NDT; d = d + 1) begin : g_depth
        for (w = 0; w < NWT; w = w + 1) begin : g_width
          if (DEEP) begin : g_deep
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (en && (tsel == d)),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (wide_wdata[w*MW+:MW]),
                .rd_out(tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end else begin : g_shallow
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (en && (tsel == d)),
                .we_in (we),
                .addr_in(tile_addr),
                .wd_in (wide_wdata[w*MW+:MW]),
                .rd_out(tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end
        end
      end

      if (NDT < (1 << TSEL_W)) begin : g_pad
        assign tile_rdata[(1<<TSEL_W)*NWT*MW-1:NDT*NWT*MW] = {((1 << TSEL_W) - NDT) * NWT * MW{1'b0}};
      end

      assign rdata = tile_rdata[tsel_reg*NWT*MW+:WIDTH];
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
