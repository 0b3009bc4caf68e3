`include "ipr_defs.vh"

module ipr_cp_window (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [              `IPR_NLANE-1:0] bx_valid,
    input  wire [`IPR_NLANE*`IPR_STREAM_W-1:0] bx_stream,
    input  wire [             4*`IPR_BX_W-1:0] bx_data,
    input  wire [  `IPR_NLANE*`IPR_KEPT_W-1:0] bx_index,
    input  wire [              `IPR_TAG_W-1:0] bx_tag,
    output wire [              `IPR_TAG_W-1:0] ctx_rd_tag,
    // only the size, repetition count and stream mask are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               `IPR_CX_W-1:0] ctx_rd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                fin_valid,
    input  wire                                fin_ready,
    output wire [         8*`IPR_FFT_IN_W-1:0] fin_data,
    output wire                                fin_first,
    output wire                                fin_last,
    output wire [              `IPR_TAG_W-1:0] fin_tag,
    output wire [           `IPR_STREAM_W-1:0] fin_stream,
    output wire [         `IPR_FFT_LOG2_W-1:0] fin_log2n,
    output wire [              `IPR_EXP_W-1:0] fin_exp
);

  localparam NSTREAM = `IPR_NSTREAM;
  localparam TW = `IPR_TAG_W;
  localparam RING_W = `IPR_RING_W;
  localparam OUT_W = `IPR_FFT_IN_W;
  localparam WORD_W = 8 * RING_W;
  localparam LOG2N_WIDE = 4'd13;
  localparam JOB_DEPTH = 2;
  // a transform read reaches rd_data of its stream four cycles after issue
  localparam READ_LATENCY = 4;
  // the reads in flight and one word waiting keep a job without gaps
  localparam OUT_DEPTH = 8;
  localparam OUT_COUNT_W = 4;
  localparam [OUT_COUNT_W-1:0] OUT_LAST = OUT_DEPTH - 1;
  localparam OUT_ENTRY_W = 8 * OUT_W + 2 + TW + 3 + 4 + `IPR_EXP_W;

  // context read, the header returns with the registered samples
  assign ctx_rd_tag = bx_tag;

  reg [              `IPR_NLANE-1:0] bx_valid_reg;
  reg [`IPR_NLANE*`IPR_STREAM_W-1:0] bx_stream_reg;
  reg [             4*`IPR_BX_W-1:0] bx_data_reg;
  reg [  `IPR_NLANE*`IPR_KEPT_W-1:0] bx_index_reg;
  reg [                      TW-1:0] bx_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bx_valid_reg <= 2'b00;
    end else begin
      bx_valid_reg <= bx_valid;
    end
    bx_stream_reg <= bx_stream;
    bx_data_reg   <= bx_data;
    bx_index_reg  <= bx_index;
    bx_tag_reg    <= bx_tag;
  end

  wire [`IPR_FFT_LOG2_W-1:0] hdr_log2n = ctx_rd_hdr[`IPR_CX_FFT_LOG2];
  wire [`IPR_NREP_W-1:0] hdr_nrep = ctx_rd_hdr[`IPR_CX_NREP];
  wire [`IPR_SMASK_W-1:0] hdr_smask = ctx_rd_hdr[`IPR_CX_SMASK];

  // occasion in progress
  reg [TW-1:0] occ_tag_reg;
  reg [`IPR_FFT_LOG2_W-1:0] occ_log2n_reg;
  reg [`IPR_SMASK_W-1:0] occ_smask_reg;
  reg [`IPR_RING_THIRD_W-1:0] base_third_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      occ_tag_reg   <= {TW{1'b0}};
      occ_log2n_reg <= LOG2N_WIDE;
      occ_smask_reg <= 8'd0;
    end else if (|bx_valid_reg) begin
      occ_tag_reg   <= bx_tag_reg;
      occ_log2n_reg <= hdr_log2n;
      occ_smask_reg <= hdr_smask;
    end
  end

  // repetition and position of each lane
  reg [NSTREAM-1:0] lane_hit[0:1];
  reg [`IPR_POSITION_W-1:0] lane_position[0:1];
  reg [`IPR_NLANE-1:0] lane_first;
  reg [`IPR_NLANE-1:0] lane_last;
  reg [`IPR_NLANE-1:0] lane_end;
  integer k;

  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin : l_lane
      reg [`IPR_KEPT_W-1:0] index;
      reg [19:0] rep;
      index = bx_index_reg[`IPR_KEPT_W*k+:`IPR_KEPT_W];
      rep = index >> hdr_log2n;
      lane_first[k] = rep == 20'd0;
      lane_last[k] = rep == {16'd0, hdr_nrep} - 20'd1;
      lane_position[k] = index[12:0] & ~(13'h1fff << hdr_log2n);
      lane_end[k] = lane_last[k] && (lane_position[k] == ~(13'h1fff << hdr_log2n));
      lane_hit[k] = bx_valid_reg[k] ? (8'd1 << bx_stream_reg[3*k+:3]) : 8'd0;
    end
  end

  // ring, one slice of three banks per stream
  wire [NSTREAM-1:0] stream_done;
  wire [`IPR_RING_MAG_W*NSTREAM-1:0] stream_peak;
  wire [WORD_W-1:0] stream_rd_data[0:NSTREAM-1];
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*NSTREAM-1:0] bank_clash;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NSTREAM-1:0] rd_en;
  wire [`IPR_RING_WORD_W-1:0] rd_word;
  wire [`IPR_RING_THIRD_W-1:0] rd_base_third;

  genvar s;
  generate
    for (s = 0; s < NSTREAM; s = s + 1) begin : g_stream
      wire from_lane1 = lane_hit[1][s];
      wire sel_valid = lane_hit[0][s] || lane_hit[1][s];

      ipr_cpw_stream u_stream (
          .clk             (clk),
          .rst_n           (rst_n),
          .sample_valid    (sel_valid),
          .sample_data     (from_lane1 ? bx_data_reg[32+:32] : bx_data_reg[0+:32]),
          .sample_position (from_lane1 ? lane_position[1] : lane_position[0]),
          .sample_rep_first(from_lane1 ? lane_first[1] : lane_first[0]),
          .sample_rep_last (from_lane1 ? lane_last[1] : lane_last[0]),
          .sample_block_end(from_lane1 ? lane_end[1] : lane_end[0]),
          .base_third      (base_third_reg),
          .rd_en           (rd_en[s]),
          .rd_word         (rd_word),
          .rd_base_third   (rd_base_third),
          .rd_data         (stream_rd_data[s]),
          .peak            (stream_peak[19*s+:19]),
          .done            (stream_done[s]),
          .bank_clash      (bank_clash[3*s+:3])
      );
    end
  endgenerate

  // the occasion ends with the last word of its highest stream
  reg [`IPR_STREAM_W-1:0] top_stream;
  integer t;

  always @(*) begin
    top_stream = 3'd0;
    for (t = 0; t < NSTREAM; t = t + 1) begin
      if (occ_smask_reg[t]) begin
        top_stream = t[2:0];
      end
    end
  end

  reg occ_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      occ_done_reg <= 1'b0;
    end else begin
      occ_done_reg <= stream_done[top_stream];
    end
  end

  // normalisation shift of every stream, sh = bits - 17
  reg [5*NSTREAM-1:0] peak_bits;
  integer i;

  always @(*) begin
    for (t = 0; t < NSTREAM; t = t + 1) begin
      peak_bits[5*t+:5] = 5'd0;
      for (i = 0; i < 19; i = i + 1) begin
        if (stream_peak[19*t+i]) begin
          peak_bits[5*t+:5] = i[4:0] + 5'd1;
        end
      end
    end
  end

  // finished occasions waiting for their jobs
  localparam JOB_W = TW + 4 + 8 + 2 + 5 * NSTREAM;

  reg [JOB_W-1:0] job_reg[0:JOB_DEPTH-1];
  reg job_wr_ptr_reg;
  reg job_rd_ptr_reg;
  reg [1:0] job_count_reg;
  wire job_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_wr_ptr_reg <= 1'b0;
      job_rd_ptr_reg <= 1'b0;
      job_count_reg  <= 2'd0;
      base_third_reg <= 2'd0;
    end else begin
      if (occ_done_reg) begin
        job_wr_ptr_reg <= !job_wr_ptr_reg;
        if (occ_log2n_reg == LOG2N_WIDE) begin
          base_third_reg <= (base_third_reg == 2'd0) ? 2'd2 : base_third_reg - 2'd1;
        end else begin
          base_third_reg <= (base_third_reg == 2'd2) ? 2'd0 : base_third_reg + 2'd1;
        end
      end
      if (job_pop) begin
        job_rd_ptr_reg <= !job_rd_ptr_reg;
      end
      job_count_reg <= job_count_reg + {1'b0, occ_done_reg} - {1'b0, job_pop};
    end
  end

  always @(posedge clk) begin
    if (occ_done_reg) begin
      job_reg[job_wr_ptr_reg] <= {
        peak_bits, base_third_reg, occ_smask_reg, occ_log2n_reg, occ_tag_reg
      };
    end
  end

  wire [JOB_W-1:0] head = job_reg[job_rd_ptr_reg];
  wire [TW-1:0] head_tag = head[0+:TW];
  wire [`IPR_FFT_LOG2_W-1:0] head_log2n = head[TW+:4];
  wire [`IPR_SMASK_W-1:0] head_smask = head[TW+4+:8];
  wire [`IPR_RING_THIRD_W-1:0] head_base = head[TW+12+:2];
  wire [5*NSTREAM-1:0] head_bits = head[TW+14+:5*NSTREAM];

  // reader walks the streams of the mask in order
  reg reading_reg;
  reg [`IPR_STREAM_W-1:0] read_stream_reg;
  reg [`IPR_RING_WORD_W-1:0] read_word_reg;

  wire [`IPR_RING_WORD_W-1:0] last_word = ~(11'h7ff << (head_log2n - 4'd2));
  reg [`IPR_STREAM_W-1:0] first_stream;
  reg [`IPR_STREAM_W-1:0] next_stream;
  reg next_exists;

  always @(*) begin
    first_stream = 3'd0;
    next_stream  = 3'd0;
    next_exists  = 1'b0;
    for (t = NSTREAM - 1; t >= 0; t = t - 1) begin
      if (head_smask[t]) begin
        first_stream = t[2:0];
        if (t > read_stream_reg) begin
          next_stream = t[2:0];
          next_exists = 1'b1;
        end
      end
    end
  end

  // queue entries not yet claimed by a read in flight
  reg [OUT_COUNT_W-1:0] room_reg;
  wire out_pop;
  wire issue = reading_reg && (room_reg != {OUT_COUNT_W{1'b0}});
  wire stream_end = read_word_reg == last_word;

  assign job_pop = issue && stream_end && !next_exists;
  assign rd_word = read_word_reg;
  assign rd_base_third = head_base;
  assign rd_en = issue ? (8'd1 << read_stream_reg) : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg     <= 1'b0;
      read_stream_reg <= 3'd0;
      read_word_reg   <= 11'd0;
    end else if (!reading_reg) begin
      if (job_count_reg != 2'd0) begin
        reading_reg     <= 1'b1;
        read_stream_reg <= first_stream;
        read_word_reg   <= 11'd0;
      end
    end else if (issue) begin
      if (!stream_end) begin
        read_word_reg <= read_word_reg + 11'd1;
      end else if (next_exists) begin
        read_stream_reg <= next_stream;
        read_word_reg   <= 11'd0;
      end else begin
        reading_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg <= OUT_DEPTH[OUT_COUNT_W-1:0];
    end else begin
      room_reg <= room_reg - {{(OUT_COUNT_W - 1) {1'b0}}, issue}
          + {{(OUT_COUNT_W - 1) {1'b0}}, out_pop};
    end
  end

  // job fields follow the read until its word leaves the stream
  localparam FIELD_W = 3 + 1 + 1 + TW + 4 + 5;

  wire [FIELD_W-1:0] issue_field = {
    head_bits[5*read_stream_reg+:5],
    head_log2n,
    head_tag,
    stream_end,
    read_word_reg == 11'd0,
    read_stream_reg
  };
  reg [READ_LATENCY:1] read_valid_reg;
  reg [FIELD_W-1:0] read_field_reg[1:READ_LATENCY];
  integer r;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= {READ_LATENCY{1'b0}};
    end else begin
      read_valid_reg <= {read_valid_reg[READ_LATENCY-1:1], issue};
    end
    if (issue) begin
      read_field_reg[1] <= issue_field;
    end
    for (r = 2; r <= READ_LATENCY; r = r + 1) begin
      if (read_valid_reg[r-1]) begin
        read_field_reg[r] <= read_field_reg[r-1];
      end
    end
  end

  // ring word of the stream read, with the normalisation shift decoded
  wire [FIELD_W-1:0] read_field = read_field_reg[READ_LATENCY];
  reg ring_valid_reg;
  reg [WORD_W-1:0] ring_word_reg;
  reg [`IPR_STREAM_W-1:0] ring_stream_reg;
  reg ring_first_reg;
  reg ring_last_reg;
  reg [TW-1:0] ring_tag_reg;
  reg [`IPR_FFT_LOG2_W-1:0] ring_log2n_reg;
  reg [4:0] ring_bits_reg;
  reg ring_right_reg;
  reg ring_half_reg;
  reg [4:0] ring_left_reg;
  wire [4:0] read_bits = read_field[9+TW+:5];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_valid_reg <= 1'b0;
    end else begin
      ring_valid_reg <= read_valid_reg[READ_LATENCY];
    end
    if (read_valid_reg[READ_LATENCY]) begin
      ring_word_reg   <= stream_rd_data[read_field[2:0]];
      ring_stream_reg <= read_field[2:0];
      ring_first_reg  <= read_field[3];
      ring_last_reg   <= read_field[4];
      ring_tag_reg    <= read_field[5+:TW];
      ring_log2n_reg  <= read_field[5+TW+:4];
      ring_bits_reg   <= read_bits;
      ring_right_reg  <= read_bits > 5'd17;
      ring_half_reg   <= read_bits[1:0] == 2'd2;
      ring_left_reg   <= 5'd17 - read_bits;
    end
  end

  // normalise to 18 bits
  reg [8*OUT_W-1:0] normalised;
  integer v;

  always @(*) begin
    for (v = 0; v < 8; v = v + 1) begin : l_value
      reg [RING_W-1:0] value;
      reg [  RING_W:0] rounded;
      reg [ OUT_W-1:0] result;
      value = ring_word_reg[v*RING_W+:RING_W];
      if (ring_half_reg) begin
        rounded = $signed({value[RING_W-1], value} + 21'd1) >>> 1;
      end else begin
        rounded = $signed({value[RING_W-1], value} + 21'd2) >>> 2;
      end
      if (!rounded[RING_W] && |rounded[RING_W-1:OUT_W-1]) begin
        result = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else begin
        result = rounded[OUT_W-1:0];
      end
      if (!ring_right_reg) begin
        result = value[OUT_W-1:0] << ring_left_reg;
      end
      normalised[v*OUT_W+:OUT_W] = result;
    end
  end

  reg norm_valid_reg;
  reg [8*OUT_W-1:0] norm_data_reg;
  reg [`IPR_STREAM_W-1:0] norm_stream_reg;
  reg norm_first_reg;
  reg norm_last_reg;
  reg [TW-1:0] norm_tag_reg;
  reg [`IPR_FFT_LOG2_W-1:0] norm_log2n_reg;
  reg [`IPR_EXP_W-1:0] norm_exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= ring_valid_reg;
    end
    if (ring_valid_reg) begin
      norm_data_reg   <= normalised;
      norm_stream_reg <= ring_stream_reg;
      norm_first_reg  <= ring_first_reg;
      norm_last_reg   <= ring_last_reg;
      norm_tag_reg    <= ring_tag_reg;
      norm_log2n_reg  <= ring_log2n_reg;
      norm_exp_reg    <= {3'd0, ring_bits_reg} - 8'd17;
    end
  end

  // Output queue with its head in entry 0, so that the ports are driven
  // straight from registers. An entry moves down on every pop.
  wire [OUT_ENTRY_W-1:0] out_entry = {
    norm_exp_reg,
    norm_log2n_reg,
    norm_stream_reg,
    norm_tag_reg,
    norm_last_reg,
    norm_first_reg,
    norm_data_reg
  };
  reg [OUT_ENTRY_W-1:0] out_reg[0:OUT_DEPTH-1];
  reg [OUT_COUNT_W-1:0] out_count_reg;
  wire [OUT_COUNT_W-1:0] out_fill = out_count_reg - {{(OUT_COUNT_W - 1) {1'b0}}, out_pop};
  integer e;

  assign out_pop = fin_valid && fin_ready;

  wire [OUT_COUNT_W-1:0] out_count_next = out_fill + {{(OUT_COUNT_W - 1) {1'b0}}, norm_valid_reg};
  reg out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg <= {OUT_COUNT_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      out_count_reg <= out_count_next;
      out_valid_reg <= out_count_next != {OUT_COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < OUT_DEPTH - 1; e = e + 1) begin
      if (norm_valid_reg && out_fill == e[OUT_COUNT_W-1:0]) begin
        out_reg[e] <= out_entry;
      end else if (out_pop) begin
        out_reg[e] <= out_reg[e+1];
      end
    end
    if (norm_valid_reg && out_fill == OUT_LAST) begin
      out_reg[OUT_DEPTH-1] <= out_entry;
    end
  end

  wire [OUT_ENTRY_W-1:0] out_head = out_reg[0];

  assign fin_valid  = out_valid_reg;
  assign fin_data   = out_head[0+:8*OUT_W];
  assign fin_first  = out_head[8*OUT_W];
  assign fin_last   = out_head[8*OUT_W+1];
  assign fin_tag    = out_head[8*OUT_W+2+:TW];
  assign fin_stream = out_head[8*OUT_W+2+TW+:3];
  assign fin_log2n  = out_head[8*OUT_W+5+TW+:4];
  assign fin_exp    = out_head[8*OUT_W+9+TW+:`IPR_EXP_W];

endmodule
