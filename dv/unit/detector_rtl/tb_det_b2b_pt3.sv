module tb_det_b2b_pt3;

  tb_det_rtl #(
      .BACK  (1'b1),
      .PT_LAT(3)
  ) bench ();

endmodule
