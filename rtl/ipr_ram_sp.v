module ipr_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    // macro shape, used only with macros
    /* verilator lint_off UNUSEDPARAM */
    parameter [63:0] SHAPE = "AUTO",
    /* verilator lint_on UNUSEDPARAM */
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
  // A named shape places that macro at any size. Without one, arrays of
  // 4,096 bits or less are flops, and 256-deep tiles serve up to 1,024 words,
  // where they take less area than the 2,048-deep macro.
  localparam BITS = DEPTH * WIDTH;
  localparam AUTO = (SHAPE == "AUTO");
  localparam USE_2048X39 = AUTO ? (DEPTH > 1024) : (SHAPE == "2048x39");
  localparam USE_256X128 = !AUTO && (SHAPE == "256x128");
  localparam USE_512X8 = !AUTO && (SHAPE == "512x8");
  localparam MD = USE_2048X39 ? 2048 : (USE_512X8 ? 512 : 256);
  localparam MW = USE_2048X39 ? 39 : (USE_256X128 ? 128 : (USE_512X8 ? 8 : 32));
  localparam MA = $clog2(MD);
  localparam NDT = (DEPTH + MD - 1) / MD;
  localparam NWT = (WIDTH + MW - 1) / MW;
  localparam TSEL_W = (NDT > 1) ? $clog2(NDT) : 1;

  generate
    if (AUTO && BITS <= 4096) begin : g_flops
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
      wire [MA-1:0] tile_addr;
      reg [TSEL_W-1:0] tsel_reg;
      wire [TSEL_W-1:0] tsel;
      genvar d, w;

      if (AW < MA) begin : g_narrow
        assign tile_addr = {{(MA - AW) {1'b0}}, addr};
      end else begin : g_full
        assign tile_addr = addr[MA-1:0];
      end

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
          if (USE_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (en && (tsel == d)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wide_wdata[w*MW+:MW]),
                .rd_out (tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end else if (USE_256X128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (en && (tsel == d)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wide_wdata[w*MW+:MW]),
                .rd_out (tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end else if (USE_512X8) begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (en && (tsel == d)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wide_wdata[w*MW+:MW]),
                .rd_out (tile_rdata[(d*NWT+w)*MW+:MW])
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (en && (tsel == d)),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wide_wdata[w*MW+:MW]),
                .rd_out (tile_rdata[(d*NWT+w)*MW+:MW])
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
  // The model holds every word that the address can name, so that a read
  // never passes the end of the array. Accesses at or above DEPTH are flagged
  // by the wrapper's checker.
  localparam MODEL_DEPTH = 1 << AW;

  reg [WIDTH-1:0] mem[0:MODEL_DEPTH-1];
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
