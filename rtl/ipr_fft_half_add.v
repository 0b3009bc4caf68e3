module ipr_fft_half_add #(
    parameter W = 19
) (
    input  wire [2*W-1:0] a,
    input  wire [2*W-1:0] b,
    input  wire           negate_b,
    input  wire           rotate_b,
    output wire [2*W-1:0] result
);

  // operand b, optionally times -j, then added or subtracted
  wire [W-1:0] b_re = rotate_b ? b[2*W-1:W] : b[W-1:0];
  wire [W-1:0] b_im = rotate_b ? -b[W-1:0] : b[2*W-1:W];

  // bit 0 is dropped by the halving
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W:0] sum_re = negate_b ? {a[W-1], a[W-1:0]} - {b_re[W-1], b_re} + 1'b1
                                 : {a[W-1], a[W-1:0]} + {b_re[W-1], b_re} + 1'b1;
  wire [W:0] sum_im = negate_b ? {a[2*W-1], a[2*W-1:W]} - {b_im[W-1], b_im} + 1'b1
                                 : {a[2*W-1], a[2*W-1:W]} + {b_im[W-1], b_im} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result = {sum_im[W:1], sum_re[W:1]};

endmodule
