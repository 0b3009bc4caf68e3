module tb_det_rate_pt3;

  tb_det_rtl #(
      .RATE  (1'b1),
      .PT_LAT(3)
  ) bench ();

endmodule
