module tb_det_gap_edges;

  tb_det_rtl #(.GAP_EDGES(1'b1)) bench ();

endmodule
