module tb_det_latency;

  tb_det_rtl #(.WORST(1'b1)) bench ();

endmodule
