`include "ipr_defs.vh"

module ipr_fft_core #(
    parameter DATA_W    = 18,
    parameter META_W    = 8,
    parameter LOG2N_MIN = 8,
    parameter LOG2N_MAX = 13
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [       8*DATA_W-1:0] in_data,
    // framing comes from the beat count, the flags are checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       in_first,
    input  wire                       in_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`IPR_FFT_LOG2_W-1:0] in_log2n,
    input  wire                       in_inverse,
    input  wire [         META_W-1:0] in_meta,
    input  wire [     `IPR_EXP_W-1:0] in_exp,
    output wire                       out_valid,
    output wire [       8*DATA_W-1:0] out_data,
    output wire [   4*`IPR_BIN_W-1:0] out_index,
    output wire                       out_first,
    output wire                       out_last,
    output wire [`IPR_FFT_LOG2_W-1:0] out_log2n,
    output wire [         META_W-1:0] out_meta,
    output wire [     `IPR_EXP_W-1:0] out_exp
);

  localparam W = DATA_W + 1;
  localparam NSTAGE = LOG2N_MAX - 2;
  localparam TAG_W = LOG2N_MAX - 2;
  localparam INDEX_W = `IPR_BIN_W;
  localparam STAGE_LAT = 5;
  localparam RADIX4_LAT = 8;
  localparam PIPE_LAT = STAGE_LAT * NSTAGE + RADIX4_LAT;
  localparam TIME_W = 14;
  localparam JOB_DEPTH = 4;
  localparam JOB_PTR_W = 2;
  localparam JOB_W = TIME_W + `IPR_FFT_LOG2_W + 1 + META_W + `IPR_EXP_W;

  // job fields
  localparam JOB_EXP_LSB = 0;
  localparam JOB_META_LSB = JOB_EXP_LSB + `IPR_EXP_W;
  localparam JOB_INV_BIT = JOB_META_LSB + META_W;
  localparam JOB_LOG2N_LSB = JOB_INV_BIT + 1;
  localparam JOB_START_LSB = JOB_LOG2N_LSB + `IPR_FFT_LOG2_W;

  // size masks
  function [TAG_W-1:0] position_mask;
    input [`IPR_FFT_LOG2_W-1:0] log2n;
    begin
      position_mask = ~({TAG_W{1'b1}} << (log2n - 4'd2));
    end
  endfunction

  // input side state
  reg mid_job_reg;
  reg [TAG_W-1:0] beat_count_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [`IPR_FFT_LOG2_W-1:0] size_reg;
  reg [TIME_W-1:0] time_reg;
  reg [JOB_PTR_W:0] job_count_reg;

  wire pipeline_empty = !mid_job_reg && (job_count_reg == 0);
  wire job_room = job_count_reg < JOB_DEPTH;
  wire aligned = (tag_reg & position_mask(size_reg)) == {TAG_W{1'b0}};
  wire can_start = job_room && (pipeline_empty || ((in_log2n == size_reg) && aligned));

  assign in_ready = mid_job_reg || can_start;

  // The whole pipeline holds while a job is open and its source pauses.
  // Between jobs it keeps moving so that the last job drains.
  wire advance = !(mid_job_reg && !in_valid);
  wire accept = in_valid && in_ready;
  wire accept_start = accept && !mid_job_reg;
  wire accept_end = accept && (beat_count_reg == position_mask(mid_job_reg ? size_reg : in_log2n));

  // jobs restart the position count when the pipeline is empty
  wire [TAG_W-1:0] beat_tag = (accept_start && pipeline_empty) ? {TAG_W{1'b0}} : tag_reg;

  wire job_pop;
  reg [JOB_W-1:0] job_reg[0:JOB_DEPTH-1];
  reg [JOB_PTR_W-1:0] job_wr_ptr_reg;
  reg [JOB_PTR_W-1:0] job_rd_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mid_job_reg    <= 1'b0;
      beat_count_reg <= {TAG_W{1'b0}};
      tag_reg        <= {TAG_W{1'b0}};
      size_reg       <= LOG2N_MAX[3:0];
      time_reg       <= {TIME_W{1'b0}};
      job_count_reg  <= {(JOB_PTR_W + 1) {1'b0}};
      job_wr_ptr_reg <= {JOB_PTR_W{1'b0}};
      job_rd_ptr_reg <= {JOB_PTR_W{1'b0}};
    end else begin
      if (advance) begin
        tag_reg  <= beat_tag + 1'b1;
        time_reg <= time_reg + 1'b1;
      end
      if (accept) begin
        mid_job_reg    <= !accept_end;
        beat_count_reg <= accept_end ? {TAG_W{1'b0}} : beat_count_reg + 1'b1;
      end
      if (accept_start && pipeline_empty) begin
        size_reg <= in_log2n;
      end
      if (accept_start) begin
        job_wr_ptr_reg <= job_wr_ptr_reg + 1'b1;
      end
      if (job_pop) begin
        job_rd_ptr_reg <= job_rd_ptr_reg + 1'b1;
      end
      job_count_reg <= job_count_reg + {{JOB_PTR_W{1'b0}}, accept_start}
                - {{JOB_PTR_W{1'b0}}, job_pop};
    end
  end

  wire [`IPR_EXP_W-1:0] job_exp = in_exp + {4'd0, in_log2n} + 8'd1;

  always @(posedge clk) begin
    if (accept_start) begin
      job_reg[job_wr_ptr_reg] <= {time_reg, in_log2n, in_inverse, in_meta, job_exp};
    end
  end

  // input register, inverse jobs swap I and Q
  reg [8*W-1:0] in_data_reg;
  reg [TAG_W-1:0] in_tag_reg;
  integer lane;

  always @(posedge clk) begin
    if (advance) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        in_data_reg[2*lane*W+:W] <= in_inverse ?
                    {in_data[(2*lane+1)*DATA_W+DATA_W-1], in_data[(2*lane+1)*DATA_W+:DATA_W]} :
                    {in_data[2*lane*DATA_W+DATA_W-1], in_data[2*lane*DATA_W+:DATA_W]};
        in_data_reg[(2*lane+1)*W+:W] <= in_inverse ?
                    {in_data[2*lane*DATA_W+DATA_W-1], in_data[2*lane*DATA_W+:DATA_W]} :
                    {in_data[(2*lane+1)*DATA_W+DATA_W-1], in_data[(2*lane+1)*DATA_W+:DATA_W]};
      end
      in_tag_reg <= beat_tag;
    end
  end

  // lane transforms
  wire [8*W-1:0] stage_data[0:NSTAGE];
  wire [TAG_W-1:0] stage_tag[0:NSTAGE];
  wire [3:0] lane_log2 = size_reg - 4'd2;

  assign stage_data[0] = in_data_reg;
  assign stage_tag[0]  = in_tag_reg;

  genvar s;
  generate
    for (s = 0; s < NSTAGE; s = s + 1) begin : g_stage
      localparam LOG2H = NSTAGE - 1 - s;

      // stages below the smallest job's span are never bypassed
      wire active = (LOG2H < LOG2N_MIN - 2) || (LOG2H < lane_log2);

      ipr_fft_sdf_stage #(
          .W    (W),
          .LOG2H(LOG2H),
          .TAG_W(TAG_W)
      ) u_stage (
          .clk     (clk),
          .rst_n   (rst_n),
          .advance (advance),
          .active  (active),
          .in_data (stage_data[s]),
          .in_tag  (stage_tag[s]),
          .out_data(stage_data[s+1]),
          .out_tag (stage_tag[s+1])
      );
    end
  endgenerate

  // radix-4 step across lanes
  wire [  8*W-1:0] radix4_data;
  wire [TAG_W-1:0] radix4_tag;

  ipr_fft_radix4 #(
      .W    (W),
      .TAG_W(TAG_W)
  ) u_radix4 (
      .clk          (clk),
      .advance      (advance),
      .position_mask(position_mask(size_reg)),
      .in_data      (stage_data[NSTAGE]),
      .in_tag       (stage_tag[NSTAGE]),
      .out_data     (radix4_data),
      .out_tag      (radix4_tag)
  );

  // output timing from the job's start time
  wire [JOB_W-1:0] head = job_reg[job_rd_ptr_reg];
  wire [TIME_W-1:0] head_start = head[JOB_START_LSB+:TIME_W];
  wire [`IPR_FFT_LOG2_W-1:0] head_log2n = head[JOB_LOG2N_LSB+:`IPR_FFT_LOG2_W];
  wire [TAG_W-1:0] head_mask = position_mask(head_log2n);
  wire [TIME_W-1:0] head_latency = PIPE_LAT[TIME_W-1:0] + {{(TIME_W - TAG_W) {1'b0}}, head_mask} + 1'b1;

  reg out_active_reg;
  reg [TAG_W-1:0] out_count_reg;
  reg out_valid_reg;

  wire head_due = (job_count_reg != 0) && (time_reg - head_start == head_latency);
  wire beat_valid = advance && (out_active_reg || head_due);
  wire beat_last = beat_valid && (out_count_reg == head_mask);

  assign job_pop = beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_active_reg <= 1'b0;
      out_count_reg  <= {TAG_W{1'b0}};
      out_valid_reg  <= 1'b0;
    end else begin
      out_valid_reg <= beat_valid;
      if (beat_valid) begin
        out_active_reg <= !beat_last;
        out_count_reg  <= beat_last ? {TAG_W{1'b0}} : out_count_reg + 1'b1;
      end
    end
  end

  // output words and bins
  reg [8*DATA_W-1:0] out_data_reg;
  reg [4*INDEX_W-1:0] out_index_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [`IPR_FFT_LOG2_W-1:0] out_log2n_reg;
  reg [META_W-1:0] out_meta_reg;
  reg [`IPR_EXP_W-1:0] out_exp_reg;

  wire [TAG_W-1:0] out_position = radix4_tag & head_mask;
  reg [TAG_W-1:0] out_reversed;
  reg [8*DATA_W-1:0] out_rounded;
  integer b;

  always @(*) begin
    out_reversed = {TAG_W{1'b0}};
    for (b = 0; b < TAG_W; b = b + 1) begin
      out_reversed[TAG_W-1-b] = out_position[b];
    end
    out_reversed = out_reversed >> (TAG_W[3:0] - head_log2n + 4'd2);
  end

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_round
      // bit 0 is dropped by the halving
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W-1:0] half = radix4_data[k*W+:W] + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(*) begin
        out_rounded[k*DATA_W+:DATA_W] = half[W-1:1];
      end
    end
  endgenerate

  wire head_inverse = head[JOB_INV_BIT];

  always @(posedge clk) begin
    if (advance) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        out_data_reg[2*lane*DATA_W+:DATA_W] <= head_inverse ?
                    out_rounded[(2*lane+1)*DATA_W+:DATA_W] : out_rounded[2*lane*DATA_W+:DATA_W];
        out_data_reg[(2*lane+1)*DATA_W+:DATA_W] <= head_inverse ?
                    out_rounded[2*lane*DATA_W+:DATA_W] : out_rounded[(2*lane+1)*DATA_W+:DATA_W];
        out_index_reg[lane*INDEX_W+:INDEX_W] <=
                    ({{(INDEX_W - 2) {1'b0}}, lane[1:0]} << (head_log2n - 4'd2))
                    | {{(INDEX_W - TAG_W) {1'b0}}, out_reversed};
      end
      out_first_reg <= out_count_reg == {TAG_W{1'b0}};
      out_last_reg  <= out_count_reg == head_mask;
      out_log2n_reg <= head_log2n;
      out_meta_reg  <= head[JOB_META_LSB+:META_W];
      out_exp_reg   <= head[JOB_EXP_LSB+:8];
    end
  end

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign out_index = out_index_reg;
  assign out_first = out_first_reg;
  assign out_last  = out_last_reg;
  assign out_log2n = out_log2n_reg;
  assign out_meta  = out_meta_reg;
  assign out_exp   = out_exp_reg;

endmodule
