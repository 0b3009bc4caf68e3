`include "ipr_defs.vh"

module ipr_prof_buf #(
    parameter PW = `IPR_PROF_W,
    parameter AW = 11
) (
    input wire clk,
    input wire rst_n,

    // running sums, two-cycle read latency
    input  wire            acc_rd_en,
    input  wire [  AW-1:0] acc_rd_addr,
    output wire [4*PW-1:0] acc_rd_data,
    input  wire            acc_wr_en,
    input  wire [  AW-1:0] acc_wr_addr,
    input  wire [4*PW-1:0] acc_wr_data,

    // final profiles
    input wire                       fin_wr_en,
    input wire [             AW-1:0] fin_wr_addr,
    input wire [`IPR_FFT_LOG2_W-1:0] fin_wr_log2n,
    input wire [           4*PW-1:0] fin_wr_data,

    // detector reads, two-cycle latency
    input  wire                      pb_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // final profiles sit in the lower half of the detector's address space
    input  wire [`IPR_PB_ADDR_W-1:0] pb_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [          4*PW-1:0] pb_rd_data,

    // storage of final profiles
    input  wire                  rsv_valid,
    input  wire [`IPR_NPROF-1:0] rsv_mask,
    input  wire                  pf_done,
    output wire [`IPR_NPROF-1:0] pb_busy
);

  localparam DEPTH = 1 << AW;
  localparam NRSV = 32;

  // The running sums are rows of two words on one-port macros. The combiner
  // reads and writes them in beat order, in runs from even addresses.
  ipr_ram_pair #(
      .DEPTH   (DEPTH),
      .WIDTH   (4 * PW),
      .READ_LAT(2),
      .SHAPE   ("256x128")
  ) u_acc (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (acc_wr_en),
      .wr_addr (acc_wr_addr),
      .wr_data (acc_wr_data),
      .wr_flush(1'b0),
      .rd_en   (acc_rd_en),
      .rd_addr (acc_rd_addr),
      .rd_data (acc_rd_data)
  );

  // final profiles on four one-port banks
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam ROW_W = AW - BANK_W;
  localparam WORD_W = 4 * PW;
  localparam BLOCK_W = AW - 6;
  localparam BLOCKS = 1 << BLOCK_W;
  localparam SIZE_W = 2;
  localparam [SIZE_W-1:0] SIZE_256 = 2'd0;
  localparam [SIZE_W-1:0] SIZE_1024 = 2'd1;
  localparam [SIZE_W-1:0] SIZE_2048 = 2'd2;

  function [SIZE_W-1:0] size_code;
    input [`IPR_FFT_LOG2_W-1:0] log2n;
    begin
      case (log2n)
        4'd10:   size_code = SIZE_1024;
        4'd11:   size_code = SIZE_2048;
        default: size_code = SIZE_256;
      endcase
    end
  endfunction

  // word A of a profile of 2^l words sits in bank {A[l-1], A[0]}
  function [BANK_W-1:0] word_bank;
    /* verilator lint_off UNUSEDSIGNAL */
    input [AW-1:0] addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_1024: word_bank = {addr[7], addr[0]};
        SIZE_2048: word_bank = {addr[8], addr[0]};
        default:   word_bank = {addr[5], addr[0]};
      endcase
    end
  endfunction

  // and at row {A[10:l], A[l-2:1]}
  function [ROW_W-1:0] word_row;
    /* verilator lint_off UNUSEDSIGNAL */
    input [AW-1:0] addr;
    /* verilator lint_on UNUSEDSIGNAL */
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_1024: word_row = {addr[AW-1:8], addr[6:1]};
        SIZE_2048: word_row = {addr[AW-1:9], addr[7:1]};
        default:   word_row = {addr[AW-1:6], addr[4:1]};
      endcase
    end
  endfunction

  // size of every 64-word block, set by its final writes
  reg  [BLOCKS*SIZE_W-1:0] block_size_reg;
  wire [       SIZE_W-1:0] write_size = size_code(fin_wr_log2n);

  always @(posedge clk) begin
    if (!rst_n) begin
      block_size_reg <= {BLOCKS{SIZE_256}};
    end else if (fin_wr_en) begin
      block_size_reg[fin_wr_addr[AW-1:6]*SIZE_W+:SIZE_W] <= write_size;
    end
  end

  // read request, bank and row registered with the address
  wire [SIZE_W-1:0] read_size = block_size_reg[pb_rd_addr[AW-1:6]*SIZE_W+:SIZE_W];
  wire [BANK_W-1:0] read_bank = word_bank(pb_rd_addr[AW-1:0], read_size);
  reg  [ BANKS-1:0] read_sel_reg;
  reg  [ BANKS-1:0] data_sel_reg;
  reg  [ ROW_W-1:0] read_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sel_reg <= {BANKS{1'b0}};
      data_sel_reg <= {BANKS{1'b0}};
    end else begin
      read_sel_reg <= pb_rd_en ? ({{(BANKS - 1) {1'b0}}, 1'b1} << read_bank) : {BANKS{1'b0}};
      data_sel_reg <= read_sel_reg;
    end
  end

  always @(posedge clk) begin
    read_row_reg <= word_row(pb_rd_addr[AW-1:0], read_size);
  end

  // final write, held one clock when its bank is being read
  wire [BANK_W-1:0] write_bank = word_bank(fin_wr_addr, write_size);
  wire [ROW_W-1:0] write_row = word_row(fin_wr_addr, write_size);
  wire [  BANKS-1:0] write_sel = (fin_wr_en && rst_n) ?
                                 ({{(BANKS - 1) {1'b0}}, 1'b1} << write_bank) : {BANKS{1'b0}};
  wire [BANKS-1:0] clash_sel = write_sel & read_sel_reg;

  // one select a bank, so that no single hold flag fans out to every bank
  reg [BANKS-1:0] hold_sel_reg;
  reg [ROW_W-1:0] hold_row_reg;
  reg [WORD_W-1:0] hold_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_sel_reg <= {BANKS{1'b0}};
    end else begin
      hold_sel_reg <= clash_sel;
    end
  end

  always @(posedge clk) begin
    if (|clash_sel) begin
      hold_row_reg  <= write_row;
      hold_data_reg <= fin_wr_data;
    end
  end

  // bank ports, the read first, then the held word, then the new write
  wire [       BANKS-1:0] bank_en = read_sel_reg | hold_sel_reg | write_sel;
  wire [       BANKS-1:0] bank_we = ~read_sel_reg;
  wire [ BANKS*ROW_W-1:0] bank_addr;
  wire [BANKS*WORD_W-1:0] bank_wdata;
  wire [BANKS*WORD_W-1:0] bank_rdata;
  reg  [      WORD_W-1:0] final_rdata;
  genvar b;
  integer r;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      assign bank_addr[b*ROW_W+:ROW_W] = read_sel_reg[b] ? read_row_reg :
                                         (hold_sel_reg[b] ? hold_row_reg : write_row);
      assign bank_wdata[b*WORD_W+:WORD_W] = hold_sel_reg[b] ? hold_data_reg : fin_wr_data;

      ipr_ram_sp #(
          .DEPTH(DEPTH / BANKS),
          .WIDTH(WORD_W),
          .SHAPE("256x128")
      ) u_final (
          .clk  (clk),
          .en   (bank_en[b]),
          .we   (bank_we[b]),
          .addr (bank_addr[b*ROW_W+:ROW_W]),
          .wdata(bank_wdata[b*WORD_W+:WORD_W]),
          .rdata(bank_rdata[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // macro output, valid in the data clock only
  always @(*) begin
    final_rdata = {WORD_W{1'b0}};
    for (r = 0; r < BANKS; r = r + 1) begin
      final_rdata = final_rdata | (data_sel_reg[r] ? bank_rdata[r*WORD_W+:WORD_W] : {WORD_W{1'b0}});
    end
  end

  assign pb_rd_data = final_rdata;

  // blocks held until the detector is done with them
  reg  [`IPR_NPROF-1:0] busy_reg;
  wire [`IPR_NPROF-1:0] done_mask;
  wire                  rsv_head_valid;

  // claims never outnumber the 32 blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  held_ready;
  wire [           5:0] held_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ipr_fifo #(
      .WIDTH(32),
      .DEPTH(NRSV)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsv_valid),
      .in_ready (held_ready),
      .in_data  (rsv_mask),
      .out_valid(rsv_head_valid),
      .out_ready(pf_done),
      .out_data (done_mask),
      .count    (held_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 32'd0;
    end else begin
      busy_reg <= (busy_reg & ~((pf_done && rsv_head_valid) ? done_mask : 32'd0))
                | (rsv_valid ? rsv_mask : 32'd0);
    end
  end

  assign pb_busy = busy_reg;

endmodule
