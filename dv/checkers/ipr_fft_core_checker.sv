module ipr_fft_core_checker #(
    parameter int LOG2N_MIN = 8,
    parameter int LOG2N_MAX = 13,
    parameter int TAG_W = 11,
    parameter int META_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic in_first,
    input logic in_last,
    input logic [3:0] in_log2n,
    input logic in_inverse,
    input logic [META_W-1:0] in_meta,
    input logic [7:0] in_exp,
    input logic mid_job_reg,
    input logic accept_start,
    input logic accept_end,
    input logic [2:0] job_count_reg,
    input logic beat_valid,
    input logic [TAG_W-1:0] out_count_reg,
    input logic [TAG_W-1:0] out_position,
    input logic out_valid,
    input logic out_first,
    input logic out_last,
    input logic [3:0] out_log2n,
    input logic [META_W-1:0] out_meta,
    input logic [7:0] out_exp
);

  int failures = 0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // input handshake and framing
  ready_in_job :
  assert property (mid_job_reg |-> in_ready)
  else begin
    failures++;
    $error("ready_in_job");
  end
  first_flag :
  assert property (in_valid && in_ready |-> in_first == !mid_job_reg)
  else begin
    failures++;
    $error("first_flag");
  end
  last_flag :
  assert property (in_valid && in_ready |-> in_last == accept_end)
  else begin
    failures++;
    $error("last_flag");
  end
  size_range :
  assert property (in_valid && !mid_job_reg |-> in_log2n >= LOG2N_MIN && in_log2n <= LOG2N_MAX)
  else begin
    failures++;
    $error("size_range");
  end
  valid_held :
  assert property (in_valid && !in_ready |=> in_valid)
  else begin
    failures++;
    $error("valid_held");
  end
  fields_held :
  assert property (mid_job_reg |-> $stable(
      in_log2n
  ) && $stable(
      in_inverse
  ) && $stable(
      in_meta
  ) && $stable(
      in_exp
  ))
  else begin
    failures++;
    $error("fields_held");
  end

  // job queue
  job_queue_bound :
  assert property (job_count_reg <= 4)
  else begin
    failures++;
    $error("job_queue_bound");
  end
  no_pop_when_empty :
  assert property (beat_valid |-> job_count_reg != 0)
  else begin
    failures++;
    $error("no_pop_when_empty");
  end

  // output position from the data path agrees with the job timing
  position_match :
  assert property (beat_valid |-> out_position == out_count_reg)
  else begin
    failures++;
    $error("position_match");
  end
  output_fields_held :
  assert property (out_valid && !out_last ##1 out_valid |-> $stable(
      out_log2n
  ) && $stable(
      out_meta
  ) && $stable(
      out_exp
  ))
  else begin
    failures++;
    $error("output_fields_held");
  end

  // A flag marks that the last valid beat closed a job. It stands in for
  // "##1 out_valid [-> 1]", which Verilator matches past the first occurrence.
  logic after_last;

  always @(posedge clk) begin
    if (!rst_n) after_last <= 1'b0;
    else if (out_valid) after_last <= out_last;
  end

  first_after_last :
  assert property (out_valid && after_last |-> out_first)
  else begin
    failures++;
    $error("first_after_last");
  end

endmodule

bind ipr_fft_core ipr_fft_core_checker #(
    .LOG2N_MIN(LOG2N_MIN),
    .LOG2N_MAX(LOG2N_MAX),
    .TAG_W(LOG2N_MAX - 2),
    .META_W(META_W)
) u_fft_core_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_first(in_first),
    .in_last(in_last),
    .in_log2n(in_log2n),
    .in_inverse(in_inverse),
    .in_meta(in_meta),
    .in_exp(in_exp),
    .mid_job_reg(mid_job_reg),
    .accept_start(accept_start),
    .accept_end(accept_end),
    .job_count_reg(job_count_reg),
    .beat_valid(beat_valid),
    .out_count_reg(out_count_reg),
    .out_position(out_position),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .out_log2n(out_log2n),
    .out_meta(out_meta),
    .out_exp(out_exp)
);
