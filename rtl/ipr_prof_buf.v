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
    input wire            fin_wr_en,
    input wire [  AW-1:0] fin_wr_addr,
    input wire [4*PW-1:0] fin_wr_data,

    // detector reads, two-cycle latency
    input  wire            pb_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // final profiles sit in the lower half of the detector's address space
    input  wire [    11:0] pb_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [4*PW-1:0] pb_rd_data,

    // storage of final profiles
    input  wire        rsv_valid,
    input  wire [31:0] rsv_mask,
    input  wire        pf_done,
    output wire [31:0] pb_busy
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

  // The final profiles are written in the transform's bit-reversed column
  // order and read in natural order, so they keep a two-port array.
  reg          pb_rd_en_reg;
  reg [AW-1:0] pb_rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pb_rd_en_reg <= 1'b0;
    end else begin
      pb_rd_en_reg <= pb_rd_en;
    end
  end

  always @(posedge clk) begin
    pb_rd_addr_reg <= pb_rd_addr[AW-1:0];
  end

  ipr_ram_dp #(
      .DEPTH(DEPTH),
      .WIDTH(4 * PW)
  ) u_final (
      .clk    (clk),
      .wr_en  (fin_wr_en),
      .wr_addr(fin_wr_addr),
      .wr_data(fin_wr_data),
      .rd_en  (pb_rd_en_reg),
      .rd_addr(pb_rd_addr_reg),
      .rd_data(pb_rd_data)
  );

  // blocks held until the detector is done with them
  reg  [31:0] busy_reg;
  wire [31:0] done_mask;
  wire        rsv_head_valid;

  // claims never outnumber the 32 blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire        held_ready;
  wire [ 5:0] held_count;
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
