module tb_det_edge;

  tb_det_rtl #(.EDGE(1'b1)) bench ();

endmodule
