module tb_det_prep_walk_lat3;

  tb_det_prep_walk #(.PT_LAT(3)) bench ();

endmodule
