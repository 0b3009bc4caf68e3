module tb_det_gap;

  tb_det_rtl #(.GAP(1'b1)) bench ();

endmodule
