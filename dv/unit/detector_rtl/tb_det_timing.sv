module tb_det_timing;

  tb_det_rtl #(.TIMING(1'b1)) bench ();

endmodule
