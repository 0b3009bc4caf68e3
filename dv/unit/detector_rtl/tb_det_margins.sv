module tb_det_margins;

  tb_det_rtl #(.MARGINS(1'b1)) bench ();

endmodule
