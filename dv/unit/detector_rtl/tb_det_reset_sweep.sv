module tb_det_reset_sweep;

  tb_det_rtl #(.SWEEP(1'b1)) bench ();

endmodule
