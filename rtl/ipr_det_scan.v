`include "ipr_defs.vh"

module ipr_det_scan #(
    parameter PIECE_W = 3 * `IPR_PROF_W + 12
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     mark_valid,
    input  wire [              7:0] mark_id,
    input  wire [             10:0] mark_start,
    input  wire [             10:0] mark_end,
    input  wire                     mark_wide,
    input  wire                     start,
    input  wire [             11:0] base,
    input  wire [              3:0] log2n,
    input  wire [             39:0] alpha_level,
    output wire                     pb_rd_en,
    output wire [             11:0] pb_rd_addr,
    input  wire [4*`IPR_PROF_W-1:0] pb_rd_data,
    output wire                     read_done,
    output wire                     done,
    output wire [             42:0] noise_sum,
    output wire [             11:0] noise_count,
    input  wire                     look_en,
    input  wire [             10:0] look_start,
    input  wire [             10:0] look_end,
    output wire [              7:0] look_owner,
    output wire [              7:0] look_target,
    output wire                     look_target_valid,
    input  wire                     piece_rd_en,
    input  wire [              1:0] piece_rd_quarter,
    input  wire [              7:0] piece_rd_id,
    output wire [      PIECE_W-1:0] piece_rd_data,
    output wire [    4*PIECE_W-1:0] heads,
    output wire [              3:0] heads_at_boundary,
    output wire [4*`IPR_PROF_W-1:0] first_powers,
    output wire [4*`IPR_PROF_W-1:0] last_powers
);

  localparam PW = `IPR_PROF_W;
  localparam NBIN = 2048;
  localparam TAIL = 8;
  // bitmaps are read as 64-bit groups first, then as a bit a cycle later
  localparam GROUP = 64;
  localparam NGROUP = NBIN / GROUP;

  reg [NBIN-1:0] start_bits_reg;
  reg [NBIN-1:0] end_bits_reg;
  reg reading_reg;
  reg [8:0] word_reg;
  reg [8:0] last_word_reg;
  reg [11:0] base_reg;
  reg [TAIL-1:0] tail_reg;
  reg read_done_reg;
  reg done_reg;

  wire [8:0] quarter_mask = last_word_reg;
  wire [3:0] quarter_shift = log2n - 4'd2;
  reg [GROUP-1:0] start_group[0:NGROUP-1];
  reg [GROUP-1:0] end_group[0:NGROUP-1];
  integer group;

  always @(*) begin
    for (group = 0; group < NGROUP; group = group + 1) begin
      start_group[group] = start_bits_reg[GROUP*group+:GROUP];
      end_group[group]   = end_bits_reg[GROUP*group+:GROUP];
    end
  end

  // a window owns its first bin if no earlier window of the profile starts there
  reg owner_valid_reg;
  reg [7:0] owner_id_reg;
  reg [10:0] owner_start_reg;
  reg [GROUP-1:0] owner_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_reg <= 1'b0;
    end else begin
      owner_valid_reg <= mark_valid && !clear;
    end
  end

  always @(posedge clk) begin
    owner_id_reg    <= mark_id;
    owner_start_reg <= mark_start;
    owner_group_reg <= start_group[mark_start[10:6]];
  end

  wire [10:0] mark_shifted = owner_start_reg >> quarter_shift;
  wire [1:0] mark_quarter = mark_shifted[1:0];
  wire [8:0] mark_offset = owner_start_reg[8:0] & quarter_mask;
  wire mark_first = owner_valid_reg && !owner_group_reg[owner_start_reg[5:0]];

  // window boundaries of the profile
  always @(posedge clk) begin
    if (clear) begin
      start_bits_reg <= {NBIN{1'b0}};
      end_bits_reg   <= {NBIN{1'b0}};
    end else if (mark_valid) begin
      start_bits_reg[mark_start] <= 1'b1;
      if (!mark_wide) begin
        end_bits_reg[mark_end] <= 1'b1;
      end
    end
  end

  // read sequencing
  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg   <= 1'b0;
      word_reg      <= 9'd0;
      tail_reg      <= {TAIL{1'b0}};
      read_done_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      read_done_reg <= 1'b0;
      done_reg      <= tail_reg[TAIL-1] && !tail_reg[TAIL-2];
      tail_reg      <= {tail_reg[TAIL-2:0], reading_reg};
      if (start && !reading_reg) begin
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

  always @(posedge clk) begin
    if (start && !reading_reg) begin
      base_reg      <= base;
      last_word_reg <= (9'd1 << quarter_shift) - 9'd1;
    end
  end

  // lookups of the bins read two cycles ago
  reg r1_valid_reg;
  reg [8:0] r1_word_reg;
  reg [GROUP-1:0] r1_start_group_reg[0:3];
  reg [GROUP-1:0] r1_end_group_reg[0:3];
  reg r2_valid_reg;
  reg [8:0] r2_word_reg;
  reg [3:0] r2_boundary_reg;
  reg [3:0] r2_start_reg;
  reg [10:0] r2_bin_reg[0:3];
  reg [10:0] lane_bin[0:3];
  reg [10:0] read_bin[0:3];
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      read_bin[lane] = ({9'd0, lane[1:0]} << quarter_shift) | {2'd0, word_reg};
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
    r1_word_reg <= word_reg;
    r2_word_reg <= r1_word_reg;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      r1_start_group_reg[lane] <= start_group[read_bin[lane][10:6]];
      r1_end_group_reg[lane] <= end_group[read_bin[lane][10:6]];
      r2_bin_reg[lane] <= lane_bin[lane];
      r2_start_reg[lane] <= r1_start_group_reg[lane][r1_word_reg[5:0]];
      r2_boundary_reg[lane] <= r1_start_group_reg[lane][r1_word_reg[5:0]] |
          r1_end_group_reg[lane][r1_word_reg[5:0]];
    end
  end

  // owner maps, one bank per quarter, read at the word during the pass
  wire [8:0] look_offset = look_start[8:0] & quarter_mask;
  wire [10:0] look_shifted = look_start >> quarter_shift;
  wire [1:0] look_quarter = look_shifted[1:0];
  wire [8:0] map_rd_addr = r1_valid_reg ? r1_word_reg : look_offset;
  wire [31:0] map_rd_data;
  reg [1:0] look_quarter_reg;
  reg [GROUP-1:0] look_group_reg;
  reg [5:0] look_low_reg;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_map
      ipr_ram_dp #(
          .DEPTH(512),
          .WIDTH(8)
      ) u_map (
          .clk    (clk),
          .wr_en  (mark_first && (mark_quarter == q)),
          .wr_addr(mark_offset),
          .wr_data(owner_id_reg),
          .rd_en  (1'b1),
          .rd_addr(map_rd_addr),
          .rd_data(map_rd_data[8*q+:8])
      );
    end
  endgenerate

  ipr_ram_dp #(
      .DEPTH(NBIN),
      .WIDTH(8)
  ) u_end_map (
      .clk    (clk),
      .wr_en  (mark_first),
      .wr_addr(owner_start_reg),
      .wr_data(owner_id_reg),
      .rd_en  (look_en),
      .rd_addr(look_end),
      .rd_data(look_target)
  );

  always @(posedge clk) begin
    if (look_en) begin
      look_quarter_reg <= look_quarter;
      look_group_reg   <= start_group[look_end[10:6]];
      look_low_reg     <= look_end[5:0];
    end
  end

  assign look_owner        = map_rd_data[8*look_quarter_reg+:8];
  assign look_target_valid = look_group_reg[look_low_reg];

  // lanes and their piece banks
  wire [PIECE_W-1:0] piece_bank_data[0:3];
  reg [1:0] piece_quarter_reg;

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_lane
      wire               wr_en;
      wire [        7:0] wr_id;
      wire [PIECE_W-1:0] wr_data;

      ipr_det_lane #(
          .PIECE_W(PIECE_W)
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .in_valid        (r2_valid_reg),
          .in_first        (r2_word_reg == 9'd0),
          .in_last         (r2_word_reg == last_word_reg),
          .in_bin          (r2_bin_reg[q]),
          .in_power        (pb_rd_data[PW*q+:PW]),
          .in_boundary     (r2_boundary_reg[q]),
          .in_owned        (r2_start_reg[q]),
          .in_owner        (map_rd_data[8*q+:8]),
          .piece_wr_en     (wr_en),
          .piece_wr_id     (wr_id),
          .piece_wr_data   (wr_data),
          .head            (heads[PIECE_W*q+:PIECE_W]),
          .head_at_boundary(heads_at_boundary[q]),
          .first_power     (first_powers[PW*q+:PW]),
          .last_power      (last_powers[PW*q+:PW])
      );

      ipr_ram_dp #(
          .DEPTH(256),
          .WIDTH(PIECE_W)
      ) u_pieces (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_id),
          .wr_data(wr_data),
          .rd_en  (piece_rd_en && (piece_rd_quarter == q)),
          .rd_addr(piece_rd_id),
          .rd_data(piece_bank_data[q])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (piece_rd_en) begin
      piece_quarter_reg <= piece_rd_quarter;
    end
  end

  assign piece_rd_data = piece_bank_data[piece_quarter_reg];

  // noise sum over the bins below the alpha level
  reg [PW-1:0] n1_power_reg[0:3];
  reg [3:0] n1_below_reg;
  reg n1_valid_reg;
  reg [PW:0] n2_pair_reg[0:1];
  reg [1:0] n2_count_reg[0:1];
  reg n2_valid_reg;

  // the sums are split at bit SPLIT so that no add is wider than 27 bits
  localparam SPLIT = 17;
  localparam HIGH_W = 43 - SPLIT;
  reg [SPLIT:0] n3_low_reg;
  reg [PW-SPLIT:0] n3_high_reg[0:1];
  reg [2:0] n3_count_reg;
  reg n3_valid_reg;
  reg [PW-SPLIT:0] n4_high_reg[0:1];
  reg n4_valid_reg;
  reg [SPLIT-1:0] sum_low_reg;
  reg [1:0] sum_carry_reg;
  reg [HIGH_W-1:0] sum_high_reg;
  reg [11:0] count_reg;
  wire [SPLIT+1:0] sum_low_next = {2'b00, sum_low_reg} + {1'b0, n3_low_reg};

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      n1_below_reg[lane] <= {8'd0, pb_rd_data[PW*lane+:PW]} < alpha_level;
      n1_power_reg[lane] <= pb_rd_data[PW*lane+:PW];
    end
    n1_valid_reg <= r2_valid_reg;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      n2_pair_reg[lane] <= (n1_below_reg[2*lane] ? {1'b0, n1_power_reg[2*lane]} : {(PW + 1) {1'b0}}) +
          (n1_below_reg[2*lane+1] ? {1'b0, n1_power_reg[2*lane+1]} : {(PW + 1) {1'b0}});
      n2_count_reg[lane] <= {1'b0, n1_below_reg[2*lane]} + {1'b0, n1_below_reg[2*lane+1]};
    end
    n2_valid_reg <= n1_valid_reg;
  end

  always @(posedge clk) begin
    n3_low_reg <= {1'b0, n2_pair_reg[0][SPLIT-1:0]} + {1'b0, n2_pair_reg[1][SPLIT-1:0]};
    for (lane = 0; lane < 2; lane = lane + 1) begin
      n3_high_reg[lane] <= n2_pair_reg[lane][PW:SPLIT];
      n4_high_reg[lane] <= n3_high_reg[lane];
    end
    n3_count_reg <= {1'b0, n2_count_reg[0]} + {1'b0, n2_count_reg[1]};
    n3_valid_reg <= n2_valid_reg;
  end

  // the low part carries into the high part one cycle later
  always @(posedge clk) begin
    if (start && !reading_reg) begin
      sum_low_reg   <= {SPLIT{1'b0}};
      sum_carry_reg <= 2'd0;
      sum_high_reg  <= {HIGH_W{1'b0}};
      count_reg     <= 12'd0;
      n4_valid_reg  <= 1'b0;
    end else begin
      n4_valid_reg  <= n3_valid_reg;
      sum_carry_reg <= 2'd0;
      if (n4_valid_reg) begin
        sum_high_reg <= sum_high_reg + {{(HIGH_W - PW + SPLIT - 1) {1'b0}}, n4_high_reg[0]} +
            {{(HIGH_W - PW + SPLIT - 1) {1'b0}}, n4_high_reg[1]} +
            {{(HIGH_W - 2) {1'b0}}, sum_carry_reg};
      end
      if (n3_valid_reg) begin
        sum_low_reg   <= sum_low_next[SPLIT-1:0];
        sum_carry_reg <= sum_low_next[SPLIT+1:SPLIT];
        count_reg     <= count_reg + {9'd0, n3_count_reg};
      end
    end
  end

  assign pb_rd_en    = reading_reg;
  assign pb_rd_addr  = base_reg + {3'd0, word_reg};
  assign read_done   = read_done_reg;
  assign done        = done_reg;
  assign noise_sum   = {sum_high_reg, sum_low_reg};
  assign noise_count = count_reg;

  wire unused_ok = &{1'b0, mark_shifted[10:2], look_shifted[10:2]};

endmodule
