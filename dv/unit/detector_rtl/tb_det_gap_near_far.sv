module tb_det_gap_near_far;

  tb_det_rtl #(.GAP(1'b1), .NEAR_FAR(1'b1)) bench ();

endmodule
