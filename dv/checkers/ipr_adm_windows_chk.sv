module ipr_adm_windows_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       adm_idle,
    input logic       push,
    input logic [8:0] last_windows,
    input logic       windows_final,
    input logic       bound_header_done,
    input logic       bound_done
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // window count of the last root
  a_windows_idle :
  assert property (adm_idle |-> last_windows == 9'd0);
  a_windows_range :
  assert property (last_windows <= 9'd256);
  a_windows_frozen :
  assert property (windows_final && $past(windows_final) |-> $stable(last_windows));
  a_windows_final_held :
  assert property (windows_final && !push |=> windows_final);
  a_windows_final_cleared :
  assert property (push |=> !windows_final);

  // the decision waits for the count to reach the end of the bound pipeline
  a_push_settled :
  assert property (push |-> windows_final && $past(windows_final, 13));
  a_done_after_header :
  assert property (bound_done |-> bound_header_done);

endmodule
