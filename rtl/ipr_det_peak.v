`include "ipr_defs.vh"

module ipr_det_peak (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [             1:0] lcode,
    input  wire [             3:0] log2n,
    input  wire [             1:0] dec,
    input  wire [             3:0] fft_log2,
    input  wire [             6:0] pre_count,
    input  wire                    peak_valid,
    input  wire                    peak_found,
    input  wire [ `IPR_PROF_W-1:0] peak_power,
    input  wire [            10:0] peak_bin,
    input  wire [             7:0] peak_finder,
    input  wire [             7:0] peak_holder,
    input  wire [            20:0] peak_t256,
    input  wire                    peaks_done,
    output wire                    res_valid,
    output wire [             5:0] res_index,
    output wire                    res_detect,
    output wire [`IPR_DELAY_W-1:0] res_delay,
    output wire [`IPR_POWER_W-1:0] res_power,
    output wire                    done
);

  localparam PW = `IPR_PROF_W;
  localparam REC_W = PW + 11 + 8 + 8 + 21;
  localparam NSET = 4;
  localparam NPRE = 64;
  localparam MASK_DEPTH = 9;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_COLLECT = 2'd1;
  localparam [1:0] ST_MASK = 2'd2;
  localparam [1:0] ST_RESULT = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [7:0] stored_reg;
  reg [7:0] read_reg;
  reg [7:0] read_next;
  reg [6:0] result_reg;
  reg [6:0] result_next;
  reg [MASK_DEPTH-1:0] mask_busy_reg;
  reg [3:0] result_busy_reg;
  reg done_reg;
  reg [2:0] top_count_reg;
  reg [NPRE-1:0] best_valid_reg;
  reg [10:0] length_reg;

  wire mask_issue = (state_reg == ST_MASK) && (read_reg != stored_reg);
  wire result_issue = (state_reg == ST_RESULT) && (result_reg != pre_count);

  always @(*) begin
    case (lcode)
      `IPR_L_139: length_reg = 11'd139;
      `IPR_L_571: length_reg = 11'd571;
      `IPR_L_839: length_reg = 11'd839;
      default:    length_reg = 11'd1151;
    endcase
  end

  always @(*) begin
    state_next  = state_reg;
    read_next   = read_reg;
    result_next = result_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_COLLECT;
        end
      end
      ST_COLLECT: begin
        if (peaks_done) begin
          state_next = ST_MASK;
          read_next  = 8'd0;
        end
      end
      ST_MASK: begin
        if (mask_issue) begin
          read_next = read_reg + 8'd1;
        end else if (mask_busy_reg == {MASK_DEPTH{1'b0}}) begin
          state_next  = ST_RESULT;
          result_next = 7'd0;
        end
      end
      default: begin
        if (result_issue) begin
          result_next = result_reg + 7'd1;
        end else if (result_busy_reg == 4'd0) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      read_reg        <= 8'd0;
      result_reg      <= 7'd0;
      stored_reg      <= 8'd0;
      mask_busy_reg   <= {MASK_DEPTH{1'b0}};
      result_busy_reg <= 4'd0;
      done_reg        <= 1'b0;
    end else begin
      state_reg       <= state_next;
      read_reg        <= read_next;
      result_reg      <= result_next;
      mask_busy_reg   <= {mask_busy_reg[MASK_DEPTH-2:0], mask_issue};
      result_busy_reg <= {result_busy_reg[2:0], result_issue};
      done_reg        <= (state_reg == ST_RESULT) && (state_next == ST_IDLE);
      if (start) begin
        stored_reg <= 8'd0;
      end else if (peak_valid && peak_found) begin
        stored_reg <= stored_reg + 8'd1;
      end
    end
  end

  // masking set, kept sorted from the strongest
  reg [PW-1:0] top_power_reg[0:NSET-1];
  reg [10:0] top_bin_reg[0:NSET-1];
  reg [7:0] top_finder_reg[0:NSET-1];
  reg [NSET-1:0] beats;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      beats[slot] = (slot >= top_count_reg) || (peak_power > top_power_reg[slot]) ||
          (peak_power == top_power_reg[slot] && peak_finder < top_finder_reg[slot]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      top_count_reg <= 3'd0;
    end else if (peak_valid && peak_found && top_count_reg != NSET) begin
      top_count_reg <= top_count_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (peak_valid && peak_found) begin
      for (slot = 0; slot < NSET; slot = slot + 1) begin
        if (beats[slot] && (slot == 0 || !beats[slot-1])) begin
          top_power_reg[slot]  <= peak_power;
          top_bin_reg[slot]    <= peak_bin;
          top_finder_reg[slot] <= peak_finder;
        end else if (beats[slot]) begin
          top_power_reg[slot]  <= top_power_reg[slot-1];
          top_bin_reg[slot]    <= top_bin_reg[slot-1];
          top_finder_reg[slot] <= top_finder_reg[slot-1];
        end
      end
    end
  end

  // found peaks wait here for the mask
  wire [REC_W-1:0] stored;

  ipr_ram_dp #(
      .DEPTH(256),
      .WIDTH(REC_W)
  ) u_peaks (
      .clk    (clk),
      .wr_en  (peak_valid && peak_found),
      .wr_addr(stored_reg),
      .wr_data({peak_power, peak_bin, peak_finder, peak_holder, peak_t256}),
      .rd_en  (mask_issue),
      .rd_addr(read_reg),
      .rd_data(stored)
  );

  wire [PW-1:0] m_power = stored[REC_W-1-:PW];
  wire [10:0] m_bin = stored[REC_W-PW-1-:11];
  wire [7:0] m_finder = stored[REC_W-PW-12-:8];

  // mask stage 1: distance and order against each member of the set
  reg [REC_W-1:0] m1_rec_reg;
  reg [11:0] m1_diff_reg[0:NSET-1];
  reg [NSET-1:0] m1_above_reg;
  wire [11:0] size = 12'd1 << log2n;

  always @(posedge clk) begin
    m1_rec_reg <= stored;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m1_diff_reg[slot] <= (m_bin >= top_bin_reg[slot]) ? {1'b0, m_bin - top_bin_reg[slot]} :
          {1'b0, top_bin_reg[slot] - m_bin};
      m1_above_reg[slot] <= (slot < top_count_reg) && ((top_power_reg[slot] > m_power) ||
          (top_power_reg[slot] == m_power && top_finder_reg[slot] < m_finder));
    end
  end

  // stage 2: cyclic distance, stage 3: lag distance
  reg [REC_W-1:0] m2_rec_reg;
  reg [11:0] m2_dist_reg[0:NSET-1];
  reg [NSET-1:0] m2_above_reg;
  reg [REC_W-1:0] m3_rec_reg;
  reg [22:0] m3_lag_reg[0:NSET-1];
  reg [NSET-1:0] m3_above_reg;

  always @(posedge clk) begin
    m2_rec_reg   <= m1_rec_reg;
    m2_above_reg <= m1_above_reg;
    m3_rec_reg   <= m2_rec_reg;
    m3_above_reg <= m2_above_reg;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m2_dist_reg[slot] <= (size - m1_diff_reg[slot] < m1_diff_reg[slot]) ?
          size - m1_diff_reg[slot] : m1_diff_reg[slot];
      m3_lag_reg[slot] <= m2_dist_reg[slot] * length_reg;
    end
  end

  // stage 4: mask level from the table
  reg [REC_W-1:0] m4_rec_reg;
  reg [15:0] m4_level_reg[0:NSET-1];
  reg [NSET-1:0] m4_above_reg;
  wire [15:0] mask_value[0:NSET-1];
  reg [22:0] lag_distance[0:NSET-1];

  always @(*) begin
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      lag_distance[slot] = m3_lag_reg[slot] >> log2n;
    end
  end

  genvar member;
  generate
    for (member = 0; member < NSET; member = member + 1) begin : g_mask
      ipr_det_mask_rom u_mask (
          .distance(lag_distance[member][10:0]),
          .value   (mask_value[member])
      );
    end
  endgenerate

  always @(posedge clk) begin
    m4_rec_reg   <= m3_rec_reg;
    m4_above_reg <= m3_above_reg;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m4_level_reg[slot] <= (lag_distance[slot][22:11] != 12'd0) ? 16'd0 : mask_value[slot];
    end
  end

  // stages 5 and 6: level of each member, split into two 16 by 16 products
  reg [REC_W-1:0] m5_rec_reg;
  reg [31:0] m5_low_reg[0:NSET-1];
  reg [31:0] m5_high_reg[0:NSET-1];
  reg [NSET-1:0] m5_above_reg;
  reg [REC_W-1:0] m6_rec_reg;
  reg [32:0] m6_limit_reg[0:NSET-1];
  reg [NSET-1:0] m6_above_reg;

  always @(posedge clk) begin
    m5_rec_reg   <= m4_rec_reg;
    m5_above_reg <= m4_above_reg;
    m6_rec_reg   <= m5_rec_reg;
    m6_above_reg <= m5_above_reg;
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      m5_low_reg[slot]   <= top_power_reg[slot][15:0] * m4_level_reg[slot];
      m5_high_reg[slot]  <= top_power_reg[slot][31:16] * m4_level_reg[slot];
      m6_limit_reg[slot] <= {1'b0, m5_high_reg[slot]} + {17'd0, m5_low_reg[slot][31:16]};
    end
  end

  // stage 7: leakage decision
  reg [NSET-1:0] masked;
  always @(*) begin
    for (slot = 0; slot < NSET; slot = slot + 1) begin
      masked[slot] = m6_above_reg[slot] && ({1'b0, m6_rec_reg[REC_W-1-:PW]} < m6_limit_reg[slot]);
    end
  end

  reg k_valid_reg;
  reg [REC_W-1:0] k_rec_reg;
  always @(posedge clk) begin
    k_valid_reg <= mask_busy_reg[MASK_DEPTH-3] && (masked == {NSET{1'b0}}) && rst_n;
    k_rec_reg   <= m6_rec_reg;
  end

  // strongest kept peak of every preamble
  reg [PW-1:0] best_power_reg[0:NPRE-1];
  reg [7:0] best_finder_reg[0:NPRE-1];
  reg [20:0] best_t256_reg[0:NPRE-1];
  wire [PW-1:0] k_power = k_rec_reg[REC_W-1-:PW];
  wire [7:0] k_finder = k_rec_reg[REC_W-PW-12-:8];
  wire [7:0] k_holder = k_rec_reg[21+:8];
  wire [5:0] k_pre = k_holder[7:2];

  // the current best is read a cycle ahead of the compare
  reg w_valid_reg;
  reg [REC_W-1:0] w_rec_reg;
  reg w_had_reg;
  reg [PW-1:0] w_power_reg;
  reg [7:0] w_finder_reg;

  always @(posedge clk) begin
    w_valid_reg  <= k_valid_reg && rst_n;
    w_rec_reg    <= k_rec_reg;
    w_had_reg    <= best_valid_reg[k_pre];
    w_power_reg  <= best_power_reg[k_pre];
    w_finder_reg <= best_finder_reg[k_pre];
  end

  // a win in the previous cycle for the same preamble is not in the read yet
  reg last_win_reg;
  reg [5:0] last_pre_reg;
  reg [PW-1:0] last_power_reg;
  reg [7:0] last_finder_reg;
  wire [PW-1:0] w_power = w_rec_reg[REC_W-1-:PW];
  wire [7:0] w_finder = w_rec_reg[REC_W-PW-12-:8];
  wire [7:0] w_holder = w_rec_reg[21+:8];
  wire [20:0] w_t256 = w_rec_reg[20:0];
  wire [5:0] w_pre = w_holder[7:2];
  wire forward = last_win_reg && (last_pre_reg == w_pre);
  wire held = forward || w_had_reg;
  wire [PW-1:0] held_power = forward ? last_power_reg : w_power_reg;
  wire [7:0] held_finder = forward ? last_finder_reg : w_finder_reg;
  wire w_wins = w_valid_reg && (!held || (w_power > held_power) ||
      (w_power == held_power && w_finder < held_finder));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      best_valid_reg <= {NPRE{1'b0}};
      last_win_reg   <= 1'b0;
    end else begin
      last_win_reg <= w_wins;
      if (w_wins) begin
        best_valid_reg[w_pre] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    last_pre_reg    <= w_pre;
    last_power_reg  <= w_power;
    last_finder_reg <= w_finder;
    if (w_wins) begin
      best_power_reg[w_pre]  <= w_power;
      best_finder_reg[w_pre] <= w_finder;
      best_t256_reg[w_pre]   <= w_t256;
    end
  end

  // delay in 1/16 sample, one preamble a clock
  wire [5:0] result_index = result_reg[5:0];
  reg r0_valid_reg;
  reg [5:0] r0_index_reg;
  reg r0_detect_reg;
  reg [PW-1:0] r0_power_reg;
  reg [20:0] r0_t256_reg;

  always @(posedge clk) begin
    r0_valid_reg  <= result_issue && rst_n;
    r0_index_reg  <= result_index;
    r0_detect_reg <= best_valid_reg[result_index];
    r0_power_reg  <= best_power_reg[result_index];
    r0_t256_reg   <= best_t256_reg[result_index];
  end

  reg r1_valid_reg;
  reg [5:0] r1_index_reg;
  reg r1_detect_reg;
  reg [PW-1:0] r1_power_reg;
  reg [24:0] r1_scaled_reg;
  wire [24:0] t256_wide = {4'd0, r0_t256_reg};
  wire [24:0] t256_triple = t256_wide + {t256_wide[23:0], 1'b0};

  always @(posedge clk) begin
    r1_valid_reg  <= r0_valid_reg && rst_n;
    r1_index_reg  <= r0_index_reg;
    r1_detect_reg <= r0_detect_reg;
    r1_power_reg  <= r0_power_reg;
    case (dec)
      `IPR_DEC_1: r1_scaled_reg <= t256_wide;
      `IPR_DEC_2: r1_scaled_reg <= {t256_wide[23:0], 1'b0};
      `IPR_DEC_3: r1_scaled_reg <= t256_triple;
      default:    r1_scaled_reg <= {t256_triple[22:0], 2'b00};
    endcase
  end

  wire [4:0] up_shift = {1'b0, fft_log2} - {1'b0, log2n} - 5'd4;
  wire [4:0] down_shift = {1'b0, log2n} + 5'd4 - {1'b0, fft_log2};
  wire scale_up = ({1'b0, fft_log2} >= {1'b0, log2n} + 5'd4);
  wire [47:0] delay_up = {23'd0, r1_scaled_reg} << up_shift;
  wire [25:0] delay_round = {1'b0, r1_scaled_reg} + ((26'd1 << down_shift) >> 1);
  wire [25:0] delay_down = delay_round >> down_shift;
  reg r2_valid_reg;
  reg [5:0] r2_index_reg;
  reg r2_detect_reg;
  reg [PW-1:0] r2_power_reg;
  reg [`IPR_DELAY_W-1:0] r2_delay_reg;

  always @(posedge clk) begin
    r2_valid_reg  <= r1_valid_reg && rst_n;
    r2_index_reg  <= r1_index_reg;
    r2_detect_reg <= r1_detect_reg;
    r2_power_reg  <= r1_detect_reg ? r1_power_reg : {PW{1'b0}};
    if (!r1_detect_reg) begin
      r2_delay_reg <= {`IPR_DELAY_W{1'b0}};
    end else begin
      r2_delay_reg <= scale_up ? delay_up[`IPR_DELAY_W-1:0] : delay_down[`IPR_DELAY_W-1:0];
    end
  end

  assign res_valid  = r2_valid_reg;
  assign res_index  = r2_index_reg;
  assign res_detect = r2_detect_reg;
  assign res_delay  = r2_delay_reg;
  assign res_power  = r2_power_reg;
  assign done       = done_reg;

  wire unused_ok = &{1'b0, delay_up[47:`IPR_DELAY_W], delay_down[25:`IPR_DELAY_W], w_rec_reg,
      w_holder[1:0], k_holder[1:0], k_power, k_finder, m1_rec_reg[0], stored[REC_W-PW-20:0]};

endmodule
