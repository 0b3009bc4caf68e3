module tb_det_sic;

  tb_det_rtl #(.SIC(1'b1)) bench ();

endmodule
