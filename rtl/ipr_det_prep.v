`include "ipr_defs.vh"

module ipr_det_prep #(
    parameter PT_LAT = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [                 1:0] set,
    input  wire [      `IPR_TAG_W-1:0] tag,
    input  wire [`IPR_ROOT_SLOT_W-1:0] root,
    input  wire [     `IPR_NPRE_W-1:0] pre_first,
    input  wire [     `IPR_NPRE_W-1:0] npre,
    input  wire [    `IPR_LCODE_W-1:0] lcode,
    input  wire [ `IPR_FFT_LOG2_W-1:0] log2n,
    output wire                        ready,
    output wire                        pt_rd_en,
    output wire [  `IPR_PT_ADDR_W-1:0] pt_rd_addr,
    input  wire [       `IPR_PT_W-1:0] pt_rd_data,
    output wire                        stop,
    output wire [     `IPR_NPRE_W-1:0] pre_next,
    output wire [     `IPR_NPRE_W-1:0] pre_count,
    output wire [      `IPR_WIN_W-1:0] win_count,
    output wire                        done,
    output wire [ `IPR_FFT_LOG2_W-1:0] cur_log2n,
    output wire                        win_valid,
    output wire [                 1:0] win_set,
    output wire [      `IPR_WIN_W-1:0] win_index,
    output wire [      `IPR_WIN_W-1:0] win_id,
    output wire [ `IPR_PROF_BIN_W-1:0] win_start,
    output wire [ `IPR_PROF_BIN_W-1:0] win_end,
    output wire [     `IPR_T256_W-1:0] win_pos,
    output wire [     `IPR_T256_W-1:0] win_len,
    output wire [      `IPR_GAP_W-1:0] win_gap_after,
    output wire [      `IPR_GAP_W-1:0] win_gap_before,
    output wire                        win_wide
);

  localparam DEPTH = 9;
  // a profile's marks and owner writes are complete this many cycles after its walk stops
  localparam DONE_DELAY = DEPTH + 3;

  reg walking_reg;
  reg [`IPR_NPRE_W-1:0] ptr_reg;
  reg [`IPR_NPRE_W-1:0] first_reg;
  reg [`IPR_PRE_INDEX_W-1:0] index_reg;
  reg [1:0] kind_reg;
  reg [`IPR_WIN_W-1:0] count_reg;
  reg [DEPTH-1:0] busy_reg;
  reg [DONE_DELAY-1:0] stop_pipe_reg;
  reg [`IPR_TAG_W-1:0] tag_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] root_reg;
  reg [`IPR_NPRE_W-1:0] npre_reg;
  reg [1:0] set_reg;
  reg [`IPR_LCODE_W-1:0] lcode_reg;
  reg [`IPR_SEQ_LEN_W-1:0] len_reg;
  reg [`IPR_RECIP_W-1:0] recip_reg;
  reg [`IPR_FFT_LOG2_W-1:0] log2n_reg;
  reg [`IPR_NPRE_W-1:0] stop_ptr_reg;
  reg [`IPR_NPRE_W-1:0] stop_count_reg;
  reg [`IPR_WIN_W-1:0] stop_windows_reg;
  reg stop_reg;

  // table entries in flight: one read a clock into a queue that holds every
  // read of the table's latency and the head. A read is placed in the queue
  // only in the cycle it returns, because the pointer moves on while the head
  // waits for its alias windows.
  localparam QDEPTH = PT_LAT + 1;
  localparam QCOUNT_W = $clog2(QDEPTH + 1);
  reg [PT_LAT-1:0] flight_reg;
  reg [`IPR_NPRE_W-1:0] flight_ptr_reg[0:PT_LAT-1];
  reg [QCOUNT_W-1:0] queue_count_reg;
  reg [`IPR_PT_W-1:0] queue_entry_reg[0:QDEPTH-1];
  reg [`IPR_NPRE_W-1:0] queue_ptr_reg[0:QDEPTH-1];
  reg [QCOUNT_W-1:0] flights;
  integer slot;

  always @(*) begin
    flights = {QCOUNT_W{1'b0}};
    for (slot = 0; slot < PT_LAT; slot = slot + 1) begin
      flights = flights + {{(QCOUNT_W - 1) {1'b0}}, flight_reg[slot]};
    end
  end

  wire arrive = flight_reg[PT_LAT-1];
  wire [`IPR_NPRE_W-1:0] arrive_ptr = flight_ptr_reg[PT_LAT-1];
  wire [`IPR_PT_W-1:0] entry_reg = queue_entry_reg[0];
  wire head_valid = walking_reg && (queue_count_reg != {QCOUNT_W{1'b0}});
  wire [`IPR_ROOT_SLOT_W-1:0] head_root = entry_reg[`IPR_PT_ROOT];
  wire [`IPR_LAG_W-1:0] entry_cv = entry_reg[`IPR_PT_CV];
  wire [`IPR_LAG_W-1:0] entry_ncs = entry_reg[`IPR_PT_NCS];
  wire [1:0] entry_nalias = entry_reg[`IPR_PT_NALIAS];
  wire [1:0] last_kind = (entry_nalias > 2'd2) ? 2'd2 : entry_nalias;
  wire head_skip = head_valid && (head_root < root_reg);
  wire emit = head_valid && (head_root == root_reg);
  wire head_stop = head_valid && (head_root > root_reg);
  wire table_end = walking_reg && (queue_count_reg == {QCOUNT_W{1'b0}}) &&
      (flight_reg == {PT_LAT{1'b0}}) && (ptr_reg >= npre_reg);
  wire stopping = head_stop || table_end;
  wire pop = head_skip || (emit && kind_reg == last_kind);
  wire [QCOUNT_W-1:0] queue_after_pop = queue_count_reg - {{(QCOUNT_W - 1) {1'b0}}, pop};
  wire [QCOUNT_W:0] queue_held = {1'b0, queue_after_pop} + {1'b0, flights};
  wire issue = walking_reg && !stopping && (ptr_reg < npre_reg) && (queue_held < QDEPTH);
  wire [PT_LAT:0] flight_next = {flight_reg, issue};
  wire pipe_empty = (busy_reg == {DEPTH{1'b0}});

  // per-length constants
  reg [`IPR_SEQ_LEN_W-1:0] len_sel;
  reg [`IPR_RECIP_W-1:0] recip_sel;
  always @(*) begin
    case (lcode)
      `IPR_L_139: begin
        len_sel   = 11'd139;
        recip_sel = 24'd15449523;
      end
      `IPR_L_571: begin
        len_sel   = 11'd571;
        recip_sel = 24'd15043668;
      end
      `IPR_L_839: begin
        len_sel   = 11'd839;
        recip_sel = 24'd10238301;
      end
      default: begin
        len_sel   = 11'd1151;
        recip_sel = 24'd14926038;
      end
    endcase
  end

  // table walk
  always @(posedge clk) begin
    if (!rst_n) begin
      walking_reg     <= 1'b0;
      ptr_reg         <= 7'd0;
      index_reg       <= 6'd0;
      kind_reg        <= 2'd0;
      count_reg       <= 8'd0;
      flight_reg      <= {PT_LAT{1'b0}};
      queue_count_reg <= {QCOUNT_W{1'b0}};
      busy_reg        <= {DEPTH{1'b0}};
      stop_reg        <= 1'b0;
      stop_pipe_reg   <= {DONE_DELAY{1'b0}};
    end else begin
      busy_reg      <= {busy_reg[DEPTH-2:0], emit};
      stop_reg      <= stopping;
      stop_pipe_reg <= {stop_pipe_reg[DONE_DELAY-2:0], stopping};
      if (stopping) begin
        flight_reg <= {PT_LAT{1'b0}};
      end else begin
        flight_reg <= flight_next[PT_LAT-1:0];
      end
      if (start && !walking_reg) begin
        walking_reg     <= 1'b1;
        ptr_reg         <= pre_first;
        index_reg       <= 6'd0;
        kind_reg        <= 2'd0;
        count_reg       <= 8'd0;
        queue_count_reg <= {QCOUNT_W{1'b0}};
      end else if (stopping) begin
        walking_reg     <= 1'b0;
        queue_count_reg <= {QCOUNT_W{1'b0}};
      end else begin
        if (issue) begin
          ptr_reg <= ptr_reg + 7'd1;
        end
        queue_count_reg <= queue_after_pop + {{(QCOUNT_W - 1) {1'b0}}, arrive};
        if (emit) begin
          count_reg <= count_reg + 8'd1;
          kind_reg  <= (kind_reg == last_kind) ? 2'd0 : kind_reg + 2'd1;
          if (kind_reg == last_kind) begin
            index_reg <= index_reg + 6'd1;
          end
        end
      end
    end
  end

  // queue data, the entries move up when the head is popped
  always @(posedge clk) begin
    flight_ptr_reg[0] <= ptr_reg;
    for (slot = 1; slot < PT_LAT; slot = slot + 1) begin
      flight_ptr_reg[slot] <= flight_ptr_reg[slot-1];
    end
    for (slot = 0; slot < QDEPTH; slot = slot + 1) begin
      if (arrive && (slot[QCOUNT_W-1:0] == queue_after_pop)) begin
        queue_entry_reg[slot] <= pt_rd_data;
        queue_ptr_reg[slot]   <= arrive_ptr;
      end else if (pop && (slot < QDEPTH - 1)) begin
        queue_entry_reg[slot] <= queue_entry_reg[slot+1];
        queue_ptr_reg[slot]   <= queue_ptr_reg[slot+1];
      end
    end
  end

  always @(posedge clk) begin
    if (start && !walking_reg) begin
      tag_reg   <= tag;
      root_reg  <= root;
      npre_reg  <= npre;
      first_reg <= pre_first;
      set_reg   <= set;
      lcode_reg <= lcode;
      len_reg   <= len_sel;
      recip_reg <= recip_sel;
      log2n_reg <= log2n;
    end
    if (stopping) begin
      stop_ptr_reg     <= head_stop ? queue_ptr_reg[0] : ptr_reg;
      stop_count_reg   <= (head_stop ? queue_ptr_reg[0] : ptr_reg) - first_reg;
      stop_windows_reg <= count_reg;
    end
  end

  integer stage;

  // geometry stage 1: shift of the window
  reg [11:0] g1_shift_reg;
  reg [`IPR_LAG_W-1:0] g1_ncs_reg;
  reg [`IPR_WIN_W-1:0] g1_id_reg;
  reg [`IPR_WIN_W-1:0] g1_index_reg;
  reg [1:0] g_set_reg[1:8];
  wire [`IPR_LAG_W-1:0] alias_offset = (kind_reg == 2'd1) ? entry_reg[`IPR_PT_ALIAS0] :
      (kind_reg == 2'd2) ? entry_reg[`IPR_PT_ALIAS1] : 11'd0;

  always @(posedge clk) begin
    g1_shift_reg <= {1'b0, entry_cv} + {1'b0, alias_offset};
    g1_ncs_reg   <= entry_ncs;
    g1_id_reg    <= {index_reg, kind_reg};
    g1_index_reg <= count_reg;
    g_set_reg[1] <= set_reg;
    for (stage = 2; stage <= 8; stage = stage + 1) begin
      g_set_reg[stage] <= g_set_reg[stage-1];
    end
  end

  // stage 2: reduce mod L, stage 3: start lag
  reg [`IPR_LAG_W-1:0] g2_shift_reg;
  reg [`IPR_LAG_W-1:0] g2_ncs_reg;
  reg [`IPR_WIN_W-1:0] g2_id_reg;
  reg [`IPR_WIN_W-1:0] g2_index_reg;
  wire [11:0] g1_reduced = g1_shift_reg - {1'b0, len_reg};

  always @(posedge clk) begin
    g2_shift_reg <= g1_reduced[11] ? g1_shift_reg[10:0] : g1_reduced[10:0];
    g2_ncs_reg   <= g1_ncs_reg;
    g2_id_reg    <= g1_id_reg;
    g2_index_reg <= g1_index_reg;
  end

  wire g2_full = (g2_ncs_reg == 11'd0) || (g2_ncs_reg >= len_reg);
  reg [`IPR_LAG_W-1:0] g3_lag_reg;
  reg [`IPR_LAG_W-1:0] g3_width_reg;
  reg [`IPR_LAG_W-1:0] g3_prior_reg;
  reg g3_wide_reg;
  reg [`IPR_WIN_W-1:0] g3_id_reg;
  reg [`IPR_WIN_W-1:0] g3_index_reg;

  always @(posedge clk) begin
    g3_lag_reg   <= (g2_shift_reg == 11'd0) ? 11'd0 : len_reg - g2_shift_reg;
    g3_width_reg <= g2_full ? len_reg : g2_ncs_reg;
    g3_prior_reg <= len_reg - 11'd1 - g2_shift_reg;
    g3_wide_reg  <= g2_full;
    g3_id_reg    <= g2_id_reg;
    g3_index_reg <= g2_index_reg;
  end

  // stage 4: end lag, and the lags after the end and before the start, mod L, whose
  // positions give the distance across a gap of one lag
  wire [12:0] after_lag = {2'b00, g3_lag_reg} + {2'b00, g3_width_reg} + 13'd1;
  wire [12:0] after_once = after_lag - {2'b00, len_reg};
  wire [12:0] after_twice = after_lag - {1'b0, len_reg, 1'b0};
  reg [11:0] g4_lag_reg;
  reg [11:0] g4_end_reg;
  reg [11:0] g4_next_reg;
  reg [11:0] g4_prior_reg;
  reg g4_wide_reg;
  reg [`IPR_WIN_W-1:0] g4_id_reg;
  reg [`IPR_WIN_W-1:0] g4_index_reg;

  always @(posedge clk) begin
    g4_lag_reg <= {1'b0, g3_lag_reg};
    g4_end_reg <= {1'b0, g3_lag_reg} + {1'b0, g3_width_reg};
    g4_next_reg  <= !after_twice[12] ? after_twice[11:0] : !after_once[12] ? after_once[11:0] :
        after_lag[11:0];
    g4_prior_reg <= {1'b0, g3_prior_reg};
    g4_wide_reg <= g3_wide_reg;
    g4_id_reg <= g3_id_reg;
    g4_index_reg <= g3_index_reg;
  end

  reg [23:0] g5_lag_high_reg;
  reg [23:0] g5_lag_low_reg;
  reg [23:0] g5_end_high_reg;
  reg [23:0] g5_end_low_reg;
  // only the low bits of these positions are needed, and no carry comes down
  localparam GAP_SUM_W = `IPR_GAP_W + 3;
  wire [23:0] next_high = g4_next_reg * recip_reg[23:12];
  wire [23:0] next_low = g4_next_reg * recip_reg[11:0];
  wire [23:0] prior_high = g4_prior_reg * recip_reg[23:12];
  wire [23:0] prior_low = g4_prior_reg * recip_reg[11:0];
  reg [GAP_SUM_W-1:0] g5_next_high_reg;
  reg [GAP_SUM_W-1:0] g5_next_low_reg;
  reg [GAP_SUM_W-1:0] g5_prior_high_reg;
  reg [GAP_SUM_W-1:0] g5_prior_low_reg;
  reg [11:0] g5_lag_reg;
  reg [11:0] g5_end_reg;
  reg g5_wide_reg;
  reg [`IPR_WIN_W-1:0] g5_id_reg;
  reg [`IPR_WIN_W-1:0] g5_index_reg;

  always @(posedge clk) begin
    g5_lag_high_reg   <= g4_lag_reg * recip_reg[23:12];
    g5_lag_low_reg    <= g4_lag_reg * recip_reg[11:0];
    g5_end_high_reg   <= g4_end_reg * recip_reg[23:12];
    g5_end_low_reg    <= g4_end_reg * recip_reg[11:0];
    g5_next_high_reg  <= next_high[GAP_SUM_W-1:0];
    g5_next_low_reg   <= next_low[12+:GAP_SUM_W];
    g5_prior_high_reg <= prior_high[GAP_SUM_W-1:0];
    g5_prior_low_reg  <= prior_low[12+:GAP_SUM_W];
    g5_lag_reg        <= g4_lag_reg;
    g5_end_reg        <= g4_end_reg;
    g5_wide_reg       <= g4_wide_reg;
    g5_id_reg         <= g4_id_reg;
    g5_index_reg      <= g4_index_reg;
  end

  // stage 6: rounded positions in 1/256 bin
  // M is the power of two above L for every length, so the rounding shift
  // n_L + 15 - m is always 15 and its half lands in bit 2 of the high sum.
  localparam [24:0] ROUND_HIGH = 25'd4;
  wire [24:0] lag_sum = {1'b0, g5_lag_high_reg} + {13'd0, g5_lag_low_reg[23:12]} + ROUND_HIGH;
  wire [24:0] end_sum = {1'b0, g5_end_high_reg} + {13'd0, g5_end_low_reg[23:12]} + ROUND_HIGH;
  wire [GAP_SUM_W-1:0] next_sum = g5_next_high_reg + g5_next_low_reg + ROUND_HIGH[GAP_SUM_W-1:0];
  wire [GAP_SUM_W-1:0] prior_sum = g5_prior_high_reg + g5_prior_low_reg + ROUND_HIGH[GAP_SUM_W-1:0];
  reg [`IPR_T256_W-1:0] g6_lag_pos_reg;
  reg [`IPR_T256_W-1:0] g6_end_pos_reg;
  reg [`IPR_GAP_W-1:0] g6_next_pos_reg;
  reg [`IPR_GAP_W-1:0] g6_prior_pos_reg;
  reg [11:0] g6_lag_reg;
  reg [11:0] g6_end_reg;
  reg g6_wide_reg;
  reg [`IPR_WIN_W-1:0] g6_id_reg;
  reg [`IPR_WIN_W-1:0] g6_index_reg;

  always @(posedge clk) begin
    g6_lag_pos_reg   <= lag_sum[23:3];
    g6_end_pos_reg   <= end_sum[23:3];
    g6_next_pos_reg  <= next_sum[GAP_SUM_W-1:3];
    g6_prior_pos_reg <= prior_sum[GAP_SUM_W-1:3];
    g6_lag_reg       <= g5_lag_reg;
    g6_end_reg       <= g5_end_reg;
    g6_wide_reg      <= g5_wide_reg;
    g6_id_reg        <= g5_id_reg;
    g6_index_reg     <= g5_index_reg;
  end

  // stage 7: lag cells of the candidate first bins
  wire [12:0] lag_guess = g6_lag_pos_reg[20:8];
  wire [12:0] end_guess = g6_end_pos_reg[20:8];
  wire [12:0] lag_guess_next = lag_guess + 13'd1;
  wire [12:0] end_guess_next = end_guess + 13'd1;
  reg [12:0] g7_lag_guess_reg;
  reg [12:0] g7_end_guess_reg;
  reg [23:0] g7_lag_cell_reg[0:1];
  reg [23:0] g7_end_cell_reg[0:1];
  reg [22:0] g7_lag_limit_reg;
  reg [22:0] g7_end_limit_reg;
  reg [`IPR_T256_W-1:0] g7_lag_pos_reg;
  reg [`IPR_T256_W-1:0] g7_len_reg;
  reg [`IPR_GAP_W-1:0] g7_gap_after_reg;
  reg [`IPR_GAP_W-1:0] g7_gap_before_reg;
  reg g7_wide_reg;
  reg [`IPR_WIN_W-1:0] g7_id_reg;
  reg [`IPR_WIN_W-1:0] g7_index_reg;

  always @(posedge clk) begin
    g7_lag_guess_reg   <= lag_guess;
    g7_end_guess_reg   <= end_guess;
    g7_lag_cell_reg[0] <= lag_guess * len_reg;
    g7_lag_cell_reg[1] <= lag_guess_next * len_reg;
    g7_end_cell_reg[0] <= end_guess * len_reg;
    g7_end_cell_reg[1] <= end_guess_next * len_reg;
    g7_lag_limit_reg   <= {11'd0, g6_lag_reg} << log2n_reg;
    g7_end_limit_reg   <= {11'd0, g6_end_reg} << log2n_reg;
    g7_lag_pos_reg     <= g6_lag_pos_reg;
    g7_len_reg         <= g6_end_pos_reg - g6_lag_pos_reg;
    g7_gap_after_reg   <= g6_next_pos_reg - g6_end_pos_reg[`IPR_GAP_W-1:0];
    g7_gap_before_reg  <= g6_lag_pos_reg[`IPR_GAP_W-1:0] - g6_prior_pos_reg;
    g7_wide_reg        <= g6_wide_reg;
    g7_id_reg          <= g6_id_reg;
    g7_index_reg       <= g6_index_reg;
  end

  // stage 8: lowest bin whose lag cell reaches the lag
  wire [12:0] lag_first = (g7_lag_cell_reg[0] >= {1'b0, g7_lag_limit_reg}) ? g7_lag_guess_reg :
      (g7_lag_cell_reg[1] >= {1'b0, g7_lag_limit_reg}) ? g7_lag_guess_reg + 13'd1 :
      g7_lag_guess_reg + 13'd2;
  wire [12:0] end_first = (g7_end_cell_reg[0] >= {1'b0, g7_end_limit_reg}) ? g7_end_guess_reg :
      (g7_end_cell_reg[1] >= {1'b0, g7_end_limit_reg}) ? g7_end_guess_reg + 13'd1 :
      g7_end_guess_reg + 13'd2;
  wire [12:0] bin_mask = (13'd1 << log2n_reg) - 13'd1;
  wire [12:0] end_wrapped = end_first & bin_mask;
  reg g8_valid_reg;
  reg [`IPR_WIN_W-1:0] g8_index_reg;
  reg [`IPR_WIN_W-1:0] g8_id_reg;
  reg [`IPR_PROF_BIN_W-1:0] g8_start_reg;
  reg [`IPR_PROF_BIN_W-1:0] g8_end_reg;
  reg [`IPR_T256_W-1:0] g8_pos_reg;
  reg [`IPR_T256_W-1:0] g8_len_reg;
  reg [`IPR_GAP_W-1:0] g8_gap_after_reg;
  reg [`IPR_GAP_W-1:0] g8_gap_before_reg;
  reg g8_wide_reg;

  always @(posedge clk) begin
    g8_valid_reg <= busy_reg[6] && rst_n;
    g8_index_reg <= g7_index_reg;
    g8_id_reg    <= g7_id_reg;
    g8_start_reg <= lag_first[10:0];
    g8_end_reg   <= end_wrapped[10:0];
    g8_pos_reg   <= g7_lag_pos_reg;
    g8_len_reg   <= g7_len_reg;
    g8_gap_after_reg  <= g7_gap_after_reg;
    g8_gap_before_reg <= g7_gap_before_reg;
    g8_wide_reg  <= g7_wide_reg;
  end

  assign ready = !walking_reg && (pipe_empty || (lcode == lcode_reg && log2n == log2n_reg));
  assign pt_rd_en = issue;
  assign pt_rd_addr = {tag_reg, ptr_reg[5:0]};
  assign stop = stop_reg;
  assign pre_next = stop_ptr_reg;
  assign pre_count = stop_count_reg;
  assign win_count = stop_windows_reg;
  assign done = stop_pipe_reg[DONE_DELAY-1];
  assign cur_log2n = log2n_reg;
  assign win_valid = g8_valid_reg;
  assign win_set = g_set_reg[8];
  assign win_index = g8_index_reg;
  assign win_id = g8_id_reg;
  assign win_start = g8_start_reg;
  assign win_end = g8_end_reg;
  assign win_pos = g8_pos_reg;
  assign win_len = g8_len_reg;
  assign win_gap_after = g8_gap_after_reg;
  assign win_gap_before = g8_gap_before_reg;
  assign win_wide = g8_wide_reg;

  wire unused_ok = &{1'b0, entry_reg, flight_next[PT_LAT], lag_first[12:11], end_wrapped[12:11], lag_sum[24],
                     lag_sum[2:0], end_sum[24], end_sum[2:0], g5_lag_low_reg[11:0],
                     g5_end_low_reg[11:0], npre_reg[6], next_high[23:GAP_SUM_W],
                     next_low[11:0], prior_high[23:GAP_SUM_W], prior_low[11:0], next_sum[2:0],
                     prior_sum[2:0]};

endmodule
