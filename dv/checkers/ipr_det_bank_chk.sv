module ipr_det_bank_chk #(
    parameter int BANKS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [BANKS-1:0] write,
    input logic [BANKS-1:0] read
);

  // every bank is a one-port array, so the stages that share it must take turns
  a_one_access: assert property (@(posedge clk) disable iff (!rst_n) (write & read) == '0)
    else $error("bank written and read in one clock: write %b read %b", write, read);

endmodule
