module ipr_ram_dp_chk #(
    parameter int DEPTH = 64,
    parameter int AW = $clog2(DEPTH),
    parameter int EN_W = 1
) (
    input logic clk,
    input logic [EN_W-1:0] wr_en,
    input logic [AW-1:0] wr_addr,
    input logic rd_en,
    input logic [AW-1:0] rd_addr
);

  int failures = 0;

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset. Its enables come from reset registers of its
  // unit, which hold their power-up state up to the first clock edge, so the
  // rules apply from the second edge on.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  write_address_in_range :
  assert property (armed && (|wr_en) |-> int'(wr_addr) < DEPTH)
  else begin
    failures++;
    $error("write_address_in_range: address %0d of depth %0d", $sampled(wr_addr), DEPTH);
  end

  read_address_in_range :
  assert property (armed && rd_en |-> int'(rd_addr) < DEPTH)
  else begin
    failures++;
    $error("read_address_in_range: address %0d of depth %0d", $sampled(rd_addr), DEPTH);
  end

endmodule

bind ipr_ram_dp ipr_ram_dp_chk #(
    .DEPTH(DEPTH),
    .AW(AW),
    .EN_W(EN_W)
) u_ram_dp_chk (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);
