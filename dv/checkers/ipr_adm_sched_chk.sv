module ipr_adm_sched_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [33:0] fft_free,
    input logic [33:0] fft_drain,
    input logic [ 3:0] fft_size,
    input logic        commit,
    input logic [ 1:0] lcode,
    input logic [ 1:0] fdm_log2,
    input logic        store_half,
    input logic        store_double,
    input logic        next_half,
    input logic [33:0] rel_free0,
    input logic [33:0] rel_free1,
    input logic [33:0] corr_done
);

  localparam logic [33:0] DRAIN_MAX = 34'd2120;

  wire [33:0] drain_lead = fft_drain - fft_free;

  // both halves for L 571 and 839 with FDM 8 and for L 1151 with FDM 4 and 8
  wire both_expected = (fdm_log2 == 2'd3 && lcode != 2'd0) || (fdm_log2 == 2'd2 && lcode == 2'd3);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the drain time follows fft_free by at most T_FL of the largest size
  a_drain_after_free :
  assert property (drain_lead <= DRAIN_MAX);
  a_size_range :
  assert property (fft_size >= 4'd11 && fft_size <= 4'd13);

  // store halves
  a_double_rule :
  assert property (##1 store_double == $past(both_expected));
  a_double_half_zero :
  assert property (store_double |-> !store_half);
  a_double_restarts :
  assert property (commit && store_double |=> !next_half);
  a_single_alternates :
  assert property (commit && !store_double |=> next_half == !$past(store_half));
  a_half_kept :
  assert property (!commit |=> next_half == $past(next_half));
  a_release_half0 :
  assert property (commit && (store_double || !store_half) |=> rel_free0 == $past(corr_done));
  a_release_half1 :
  assert property (commit && (store_double || store_half) |=> rel_free1 == $past(corr_done));

endmodule
