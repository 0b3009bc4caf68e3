module tb_det_rate;

  tb_det_rtl #(.RATE(1'b1)) bench ();

endmodule
