`include "ipr_defs.vh"

module ipr_det_scan #(
    parameter PIECE_W = 3 * `IPR_PROF_W + `IPR_PROF_BIN_W + 5,
    parameter CAND_W  = 2 * `IPR_PROF_W + `IPR_PROF_BIN_W + 2,
    parameter EDGE_W  = `IPR_PROF_W + 2
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          start,
    input  wire [                   1:0] set,
    input  wire                          parity,
    input  wire [    `IPR_PB_ADDR_W-1:0] base,
    input  wire [   `IPR_FFT_LOG2_W-1:0] log2n,
    input  wire [      `IPR_LEVEL_W-1:0] alpha_level,
    output wire                          ready,
    output wire                          pb_rd_en,
    output wire [    `IPR_PB_ADDR_W-1:0] pb_rd_addr,
    input  wire [     4*`IPR_PROF_W-1:0] pb_rd_data,
    output wire                          read_done,
    output wire                          done,
    output wire [  `IPR_NOISE_SUM_W-1:0] noise_sum,
    output wire [`IPR_NOISE_COUNT_W-1:0] noise_count,
    output wire                          lane_valid,
    output wire [                   1:0] lane_set,
    output wire [   `IPR_FFT_LOG2_W-1:0] lane_log2n,
    output wire [                   8:0] lane_word,
    input  wire [                   3:0] lane_boundary,
    input  wire [                   3:0] lane_owned,
    input  wire [      4*`IPR_WIN_W-1:0] lane_owner,
    input  wire                          piece_rd_en,
    input  wire                          piece_rd_parity,
    input  wire [                   1:0] piece_rd_quarter,
    input  wire [        `IPR_WIN_W-1:0] piece_rd_id,
    output wire [           PIECE_W-1:0] piece_rd_data,
    output wire [         8*PIECE_W-1:0] heads,
    output wire [                   7:0] heads_at_boundary,
    output wire [                   7:0] heads_owned,
    output wire [     8*`IPR_PROF_W-1:0] first_powers,
    output wire [     8*`IPR_PROF_W-1:0] last_powers,
    output wire [          8*CAND_W-1:0] before_cands,
    output wire [          8*EDGE_W-1:0] after_edges
);

  localparam PW = `IPR_PROF_W;

  reg reading_reg;
  reg [8:0] word_reg;
  reg [8:0] last_word_reg;
  reg [`IPR_PB_ADDR_W-1:0] base_reg;
  reg [1:0] set_reg;
  reg parity_reg;
  reg [`IPR_FFT_LOG2_W-1:0] log2n_reg;
  reg [`IPR_LEVEL_W-1:0] alpha_level_reg;
  reg read_done_reg;
  reg done_reg;

  wire [3:0] quarter_shift = log2n_reg - 4'd2;
  integer lane;

  // read sequencing, a gap of one cycle after every pass
  wire begin_pass = start && !reading_reg && !read_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg   <= 1'b0;
      word_reg      <= 9'd0;
      read_done_reg <= 1'b0;
    end else begin
      read_done_reg <= 1'b0;
      if (begin_pass) begin
        reading_reg <= 1'b1;
        word_reg    <= 9'd0;
      end else if (reading_reg) begin
        word_reg <= word_reg + 9'd1;
        if (word_reg == last_word_reg) begin
          reading_reg   <= 1'b0;
          read_done_reg <= 1'b1;
        end
      end
    end
  end

  // the previous pass's last bin is compared with the old level in the cycle of this update
  always @(posedge clk) begin
    if (begin_pass) begin
      base_reg        <= base;
      set_reg         <= set;
      parity_reg      <= parity;
      log2n_reg       <= log2n;
      alpha_level_reg <= alpha_level;
      last_word_reg   <= (9'd1 << (log2n - 4'd2)) - 9'd1;
    end
  end

  // bins of the words read two cycles ago
  reg r1_valid_reg;
  reg [8:0] r1_word_reg;
  reg r1_parity_reg;
  reg r1_last_reg;
  reg r2_valid_reg;
  reg [8:0] r2_word_reg;
  reg r2_parity_reg;
  reg r2_last_reg;
  reg [`IPR_PROF_BIN_W-1:0] r2_bin_reg[0:3];
  reg [`IPR_PROF_BIN_W-1:0] lane_bin[0:3];

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      lane_bin[lane] = ({9'd0, lane[1:0]} << quarter_shift) | {2'd0, r1_word_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= reading_reg;
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r1_word_reg   <= word_reg;
    r1_parity_reg <= parity_reg;
    r1_last_reg   <= (word_reg == last_word_reg);
    r2_word_reg   <= r1_word_reg;
    r2_parity_reg <= r1_parity_reg;
    r2_last_reg   <= r1_last_reg;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      r2_bin_reg[lane] <= lane_bin[lane];
    end
  end

  // lanes and their piece banks, two profiles deep
  wire [PIECE_W-1:0] piece_bank_data[0:7];
  wire [PIECE_W-1:0] lane_head[0:3];
  wire [3:0] lane_head_boundary;
  wire [3:0] lane_head_owned;
  wire [PW-1:0] lane_first[0:3];
  wire [PW-1:0] lane_second[0:3];
  wire [3:0] lane_second_owned;
  wire [PW-1:0] lane_last[0:3];
  wire [PW-1:0] lane_second_last[0:3];
  wire [3:0] lane_last_boundary;
  wire [3:0] lane_tail_owned;
  wire [3:0] lane_tail_plain;
  wire [3:0] lane_lead_valid;
  wire [3:0] lane_lead_edge;
  wire [3:0] lane_lead_left_edge;
  wire [3:0] lane_lead_ahead;
  wire [`IPR_PROF_BIN_W-1:0] lane_lead_bin[0:3];
  wire [PW-1:0] lane_lead_centre[0:3];
  wire [PW-1:0] lane_lead_left[0:3];
  reg [2:0] piece_bank_reg;
  reg write_parity_reg;

  // the lanes write a piece a cycle after it closes
  always @(posedge clk) begin
    write_parity_reg <= r2_parity_reg;
  end

  genvar q;
  genvar p;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_lane
      wire                  wr_en;
      wire [`IPR_WIN_W-1:0] wr_id;
      wire [   PIECE_W-1:0] wr_data;

      ipr_det_lane #(
          .PIECE_W(PIECE_W)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .in_valid         (r2_valid_reg),
          .in_first         (r2_word_reg == 9'd0),
          .in_last          (r2_last_reg),
          .in_bin           (r2_bin_reg[q]),
          .in_power         (pb_rd_data[PW*q+:PW]),
          .in_boundary      (lane_boundary[q]),
          .in_owned         (lane_owned[q]),
          .in_owner         (lane_owner[8*q+:8]),
          .piece_wr_en      (wr_en),
          .piece_wr_id      (wr_id),
          .piece_wr_data    (wr_data),
          .head             (lane_head[q]),
          .head_at_boundary (lane_head_boundary[q]),
          .head_owned       (lane_head_owned[q]),
          .first_power      (lane_first[q]),
          .second_power     (lane_second[q]),
          .second_owned     (lane_second_owned[q]),
          .last_power       (lane_last[q]),
          .second_last_power(lane_second_last[q]),
          .last_boundary    (lane_last_boundary[q]),
          .tail_owned       (lane_tail_owned[q]),
          .tail_plain       (lane_tail_plain[q]),
          .lead_valid       (lane_lead_valid[q]),
          .lead_edge        (lane_lead_edge[q]),
          .lead_left_edge   (lane_lead_left_edge[q]),
          .lead_ahead       (lane_lead_ahead[q]),
          .lead_bin         (lane_lead_bin[q]),
          .lead_centre      (lane_lead_centre[q]),
          .lead_left        (lane_lead_left[q])
      );

      // the last piece is written two cycles after the last bin, before the next pass
      // reaches the lanes. One bank a parity, the lane writes the parity being scanned
      // while the window stage reads the other.
      for (p = 0; p < 2; p = p + 1) begin : g_parity
        wire piece_write = wr_en && (write_parity_reg == p);
        wire piece_read = piece_rd_en && (piece_rd_quarter == q) && (piece_rd_parity == p);

        ipr_ram_sp #(
            .DEPTH(256),
            .WIDTH(PIECE_W),
            .SHAPE("256x128")
        ) u_pieces (
            .clk  (clk),
            .en   (piece_write || piece_read),
            .we   (piece_write),
            .addr (piece_write ? wr_id : piece_rd_id),
            .wdata(wr_data),
            .rdata(piece_bank_data[2*q+p])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (piece_rd_en) begin
      piece_bank_reg <= {piece_rd_quarter, piece_rd_parity};
    end
  end

  assign piece_rd_data = piece_bank_data[piece_bank_reg];

  // whether the last bin of a quarter lies in a window, from the nearest quarter with a
  // boundary at or before it
  reg [3:0] tail_covered;
  integer back;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      tail_covered[lane] = 1'b0;
      for (back = 3; back >= 0; back = back - 1) begin
        if (!lane_tail_plain[lane[1:0]-back[1:0]]) begin
          tail_covered[lane] = lane_tail_owned[lane[1:0]-back[1:0]];
        end
      end
    end
  end

  // steps across quarter edges, for the window stage
  reg [CAND_W-1:0] lane_cand[0:3];
  reg [EDGE_W-1:0] lane_edge[0:3];
  reg [1:0] earlier;
  reg [1:0] later;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      earlier = lane[1:0] - 2'd1;
      later   = lane[1:0] + 2'd1;
      if (lane_lead_edge[lane]) begin
        lane_cand[lane] = {
          lane_lead_valid[lane] && !tail_covered[earlier] && lane_last[earlier] >= lane_first[lane],
          lane_last_boundary[earlier],
          lane_lead_bin[lane],
          lane_last[earlier],
          lane_second_last[earlier]
        };
      end else begin
        lane_cand[lane] = {
          lane_lead_valid[lane] && !tail_covered[earlier] && lane_lead_ahead[lane],
          1'b0,
          lane_lead_bin[lane],
          lane_lead_centre[lane],
          lane_lead_left_edge[lane] ? lane_last[earlier] : lane_lead_left[lane]
        };
      end
      lane_edge[lane] = {
        lane_first[later] > lane_last[lane], lane_second_owned[later], lane_second[later]
      };
    end
  end

  // quarter heads, edge powers and steps, kept per profile parity for the window phase
  reg [2:0] snap_reg;
  reg snap_parity_reg;
  reg [PIECE_W-1:0] head_keep_reg[0:7];
  reg [7:0] head_boundary_keep_reg;
  reg [7:0] head_owned_keep_reg;
  reg [PW-1:0] first_keep_reg[0:7];
  reg [PW-1:0] last_keep_reg[0:7];
  reg [CAND_W-1:0] cand_keep_reg[0:7];
  reg [EDGE_W-1:0] edge_keep_reg[0:7];

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_reg <= 3'd0;
    end else begin
      snap_reg <= {snap_reg[1:0], r2_valid_reg && r2_last_reg};
    end
  end

  always @(posedge clk) begin
    if (r2_valid_reg && r2_last_reg) begin
      snap_parity_reg <= r2_parity_reg;
    end
    if (snap_reg[2]) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        head_keep_reg[{snap_parity_reg, lane[1:0]}]          <= lane_head[lane];
        head_boundary_keep_reg[{snap_parity_reg, lane[1:0]}] <= lane_head_boundary[lane];
        head_owned_keep_reg[{snap_parity_reg, lane[1:0]}]    <= lane_head_owned[lane];
        first_keep_reg[{snap_parity_reg, lane[1:0]}]         <= lane_first[lane];
        last_keep_reg[{snap_parity_reg, lane[1:0]}]          <= lane_last[lane];
        cand_keep_reg[{snap_parity_reg, lane[1:0]}]          <= lane_cand[lane];
        edge_keep_reg[{snap_parity_reg, lane[1:0]}]          <= lane_edge[lane];
      end
    end
  end

  generate
    for (q = 0; q < 8; q = q + 1) begin : g_keep
      assign heads[PIECE_W*q+:PIECE_W]      = head_keep_reg[q];
      assign first_powers[PW*q+:PW]         = first_keep_reg[q];
      assign last_powers[PW*q+:PW]          = last_keep_reg[q];
      assign before_cands[CAND_W*q+:CAND_W] = cand_keep_reg[q];
      assign after_edges[EDGE_W*q+:EDGE_W]  = edge_keep_reg[q];
    end
  endgenerate

  assign heads_at_boundary = head_boundary_keep_reg;
  assign heads_owned = head_owned_keep_reg;

  // noise sum over the bins below the alpha level
  reg [PW-1:0] n1_power_reg[0:3];
  reg [3:0] n1_below_reg;
  reg n1_valid_reg;
  reg n1_first_reg;
  reg n1_last_reg;
  // the sums are split at bit SPLIT so that no add is wider than 27 bits
  localparam SPLIT = 17;
  localparam HIGH_W = `IPR_NOISE_SUM_W - SPLIT;
  reg [SPLIT:0] n2_low_reg[0:1];
  reg [PW-SPLIT:0] n2_high_reg[0:1];
  reg [1:0] n2_count_reg[0:1];
  reg n2_valid_reg;
  reg n2_first_reg;
  reg n2_last_reg;
  reg [SPLIT+1:0] n3_low_reg;
  reg [PW-SPLIT:0] n3_high_reg[0:1];
  reg [2:0] n3_count_reg;
  reg n3_valid_reg;
  reg n3_first_reg;
  reg n3_last_reg;
  reg [PW-SPLIT:0] n4_high_reg[0:1];
  reg n4_valid_reg;
  reg n4_first_reg;
  reg n4_last_reg;
  reg [SPLIT-1:0] sum_low_reg;
  reg [2:0] sum_carry_reg;
  reg [HIGH_W-1:0] sum_high_reg;
  reg [`IPR_NOISE_COUNT_W-1:0] count_reg;
  wire [SPLIT-1:0] low_base = n3_first_reg ? {SPLIT{1'b0}} : sum_low_reg;
  wire [SPLIT+2:0] sum_low_next = {3'b000, low_base} + {1'b0, n3_low_reg};
  wire [HIGH_W-1:0] high_base = n4_first_reg ? {HIGH_W{1'b0}} : sum_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n1_valid_reg <= 1'b0;
      n2_valid_reg <= 1'b0;
      n3_valid_reg <= 1'b0;
      n4_valid_reg <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      n1_valid_reg <= r2_valid_reg;
      n2_valid_reg <= n1_valid_reg;
      n3_valid_reg <= n2_valid_reg;
      n4_valid_reg <= n3_valid_reg;
      done_reg     <= n4_valid_reg && n4_last_reg;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      // masked here, so the next stage is a bare add
      n1_below_reg[lane] <= {8'd0, pb_rd_data[PW*lane+:PW]} < alpha_level_reg;
      n1_power_reg[lane] <= ({8'd0, pb_rd_data[PW*lane+:PW]} < alpha_level_reg) ?
          pb_rd_data[PW*lane+:PW] : {PW{1'b0}};
    end
    n1_first_reg <= (r2_word_reg == 9'd0);
    n1_last_reg  <= r2_last_reg;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      n2_low_reg[lane] <= {1'b0, n1_power_reg[2*lane][SPLIT-1:0]} +
          {1'b0, n1_power_reg[2*lane+1][SPLIT-1:0]};
      n2_high_reg[lane] <= {1'b0, n1_power_reg[2*lane][PW-1:SPLIT]} +
          {1'b0, n1_power_reg[2*lane+1][PW-1:SPLIT]};
      n2_count_reg[lane] <= {1'b0, n1_below_reg[2*lane]} + {1'b0, n1_below_reg[2*lane+1]};
    end
    n2_first_reg <= n1_first_reg;
    n2_last_reg  <= n1_last_reg;
    n3_low_reg   <= {1'b0, n2_low_reg[0]} + {1'b0, n2_low_reg[1]};
    for (lane = 0; lane < 2; lane = lane + 1) begin
      n3_high_reg[lane] <= n2_high_reg[lane];
      n4_high_reg[lane] <= n3_high_reg[lane];
    end
    n3_count_reg <= {1'b0, n2_count_reg[0]} + {1'b0, n2_count_reg[1]};
    n3_first_reg <= n2_first_reg;
    n3_last_reg  <= n2_last_reg;
    n4_first_reg <= n3_first_reg;
    n4_last_reg  <= n3_last_reg;
  end

  // the low part carries into the high part one cycle later, and the first
  // word of a pass restarts both parts so that passes can follow closely
  always @(posedge clk) begin
    sum_carry_reg <= 3'd0;
    if (n4_valid_reg) begin
      sum_high_reg <= high_base + {{(HIGH_W - PW + SPLIT - 1) {1'b0}}, n4_high_reg[0]} +
          {{(HIGH_W - PW + SPLIT - 1) {1'b0}}, n4_high_reg[1]} +
          {{(HIGH_W - 3) {1'b0}}, sum_carry_reg};
    end
    if (n3_valid_reg) begin
      sum_low_reg   <= sum_low_next[SPLIT-1:0];
      sum_carry_reg <= sum_low_next[SPLIT+2:SPLIT];
      count_reg     <= (n3_first_reg ? 12'd0 : count_reg) + {9'd0, n3_count_reg};
    end
  end

  assign ready       = !reading_reg && !read_done_reg;
  assign pb_rd_en    = reading_reg;
  assign pb_rd_addr  = base_reg + {3'd0, word_reg};
  assign read_done   = read_done_reg;
  assign done        = done_reg;
  assign noise_sum   = {sum_high_reg, sum_low_reg};
  assign noise_count = count_reg;
  assign lane_valid  = reading_reg;
  assign lane_set    = set_reg;
  assign lane_log2n  = log2n_reg;
  assign lane_word   = word_reg;

endmodule
