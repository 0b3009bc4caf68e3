module tb_det_near_shift;

  tb_det_rtl #(.GAP(1'b1), .NEAR_SHIFT(1'b1)) bench ();

endmodule
