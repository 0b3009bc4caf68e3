module ipr_det_stage_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       scan_done,
    input logic       div_busy,
    input logic       fo_div_start,
    input logic       fo_div_busy,
    input logic [3:0] piece_wr,
    input logic       piece_wr_parity,
    input logic       piece_rd_en,
    input logic       piece_rd_parity,
    input logic       best_mask_rd,
    input logic       best_mask_parity,
    input logic       best_result_rd,
    input logic       best_result_parity,
    input logic       peak_store,
    input logic [1:0] peak_bank,
    input logic       mask_running,
    input logic [1:0] mask_bank,
    input logic       res_write,
    input logic [2:0] res_fo_seq,
    input logic [2:0] emit_seq,
    input logic       prep_start,
    input logic [3:0] sets_held
);

  // one division per profile and per frequency occasion, each divider is free when it starts
  a_noise_div_free: assert property (@(posedge clk) disable iff (!rst_n) scan_done |-> !div_busy)
    else $error("profile noise division started while the divider is busy");

  a_fo_div_free: assert property (@(posedge clk) disable iff (!rst_n) fo_div_start |-> !fo_div_busy)
    else $error("occasion noise division started while the divider is busy");

  // the pass writes one parity of the piece banks while the window phase reads the other
  a_piece_banks: assert property (@(posedge clk) disable iff (!rst_n)
      (piece_wr != 4'd0) && piece_rd_en |-> piece_wr_parity != piece_rd_parity)
    else $error("piece bank written and read for the same profile parity");

  // the mask and the result pass never read the same best store
  a_best_banks: assert property (@(posedge clk) disable iff (!rst_n)
      best_mask_rd && best_result_rd |-> best_mask_parity != best_result_parity)
    else $error("best store read by the mask and the result pass in one cycle");

  // a profile's window tokens are stored only once the mask of the profile three back has read its own
  a_peak_store: assert property (@(posedge clk) disable iff (!rst_n)
      peak_store && mask_running |-> peak_bank != mask_bank)
    else $error("peak stored into the bank that the mask is reading");

  // results go to the buffer of the occasion being sent or of the next one
  a_result_buffer: assert property (@(posedge clk) disable iff (!rst_n)
      res_write |-> (3'(res_fo_seq - emit_seq) <= 3'd1))
    else $error("result written %0d frequency occasions ahead of the output", res_fo_seq - emit_seq);

  // three sets of boundary bitmaps: a set is cleared only once its last user has released it
  a_sets: assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> sets_held <= 4'd2)
    else $error("boundary set reused while %0d sets are held", sets_held);

endmodule
