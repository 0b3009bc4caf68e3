module tb_det_rtl_pt3;

  tb_det_rtl #(.PT_LAT(3)) bench ();

endmodule
