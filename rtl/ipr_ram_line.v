module ipr_ram_line #(
    parameter LOG2H = 5,
    parameter WIDTH = 152,
    parameter [63:0] SHAPE = "256x128"
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             advance,
    input  wire [LOG2H-1:0] position,
    input  wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  localparam ROWS = 1 << (LOG2H - 1);
  localparam RW = LOG2H - 1;
  localparam ROW_W = 2 * WIDTH;

  wire             odd = position[0];
  wire [   RW-1:0] row = position[LOG2H-1:1];

  // Even advances fetch the row two positions ahead and odd advances write
  // their own row, so the one port sees one access a clock at most.
  wire             fetch = advance && !odd;
  wire             store = advance && odd;
  wire [   RW-1:0] fetch_row = row + 1'b1;

  reg  [WIDTH-1:0] even_word_reg;
  reg              fetched_reg;
  reg  [ROW_W-1:0] row_reg;
  reg  [WIDTH-1:0] rd_data_reg;
  wire [ROW_W-1:0] array_rdata;

  always @(posedge clk) begin
    if (fetch) begin
      even_word_reg <= wr_data;
    end
  end

  ipr_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W),
      .SHAPE(SHAPE)
  ) u_rows (
      .clk  (clk),
      .en   (advance),
      .we   (store),
      .addr (store ? row : fetch_row),
      .wdata({wr_data, even_word_reg}),
      .rdata(array_rdata)
  );

  // row register, loaded in the clock after a fetch
  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg <= 1'b0;
    end else begin
      fetched_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    if (fetched_reg) begin
      row_reg <= array_rdata;
    end
  end

  wire [ROW_W-1:0] row_now = fetched_reg ? array_rdata : row_reg;

  // word a + 1 at the advance of position a
  always @(posedge clk) begin
    if (advance) begin
      rd_data_reg <= odd ? row_now[WIDTH-1:0] : row_now[ROW_W-1:WIDTH];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
