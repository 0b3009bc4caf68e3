module ipr_ram_sp_chk #(
    parameter int DEPTH = 256,
    parameter int AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic en,
    input logic [AW-1:0] addr
);

  int failures = 0;

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset. Its enables come from reset registers of its
  // unit, which hold their power-up state up to the first clock edge, so the
  // rules apply from the second edge on.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  address_in_range :
  assert property (armed && en |-> int'(addr) < DEPTH)
  else begin
    failures++;
    $error("address_in_range: address %0d of depth %0d", $sampled(addr), DEPTH);
  end

endmodule

bind ipr_ram_sp ipr_ram_sp_chk #(
    .DEPTH(DEPTH),
    .AW(AW)
) u_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
