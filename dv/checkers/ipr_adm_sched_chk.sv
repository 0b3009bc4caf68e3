module ipr_adm_sched_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [33:0] fft_free,
    input logic [33:0] fft_drain,
    input logic [ 3:0] fft_size
);

  localparam logic [33:0] DRAIN_MAX = 34'd2120;

  wire [33:0] drain_lead = fft_drain - fft_free;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the drain time follows fft_free by at most T_FL of the largest size
  a_drain_after_free :
  assert property (drain_lead <= DRAIN_MAX);
  a_size_range :
  assert property (fft_size >= 4'd11 && fft_size <= 4'd13);

endmodule
