module tb_det_b2b;

  tb_det_rtl #(.BACK(1'b1)) bench ();

endmodule
