`include "ipr_defs.vh"

module ipr_det_marks #(
    parameter LIST_W = 2 * `IPR_WIN_W + 2 * `IPR_PROF_BIN_W + 2 * `IPR_T256_W + 2 * `IPR_GAP_W + 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire [                1:0] clear_set,
    input  wire [`IPR_FFT_LOG2_W-1:0] mark_log2n,
    input  wire                       mark_valid,
    input  wire [                1:0] mark_set,
    input  wire [     `IPR_WIN_W-1:0] mark_index,
    input  wire [     `IPR_WIN_W-1:0] mark_id,
    input  wire [`IPR_PROF_BIN_W-1:0] mark_start,
    input  wire [`IPR_PROF_BIN_W-1:0] mark_end,
    input  wire [    `IPR_T256_W-1:0] mark_pos,
    input  wire [    `IPR_T256_W-1:0] mark_len,
    input  wire [     `IPR_GAP_W-1:0] mark_gap_after,
    input  wire [     `IPR_GAP_W-1:0] mark_gap_before,
    input  wire                       mark_wide,
    input  wire                       lane_valid,
    input  wire [                1:0] lane_set,
    input  wire [`IPR_FFT_LOG2_W-1:0] lane_log2n,
    input  wire [                8:0] lane_word,
    output wire [                3:0] lane_boundary,
    output wire [                3:0] lane_owned,
    output wire [   4*`IPR_WIN_W-1:0] lane_owner,
    input  wire                       list_rd_en,
    input  wire [                1:0] list_rd_set,
    input  wire [     `IPR_WIN_W-1:0] list_rd_index,
    output wire [         LIST_W-1:0] list_rd_data,
    input  wire                       look_en,
    input  wire [                1:0] look_set,
    input  wire [`IPR_PROF_BIN_W-1:0] look_end,
    input  wire [`IPR_PROF_BIN_W-1:0] look_start,
    output wire [     `IPR_WIN_W-1:0] look_target,
    output wire                       look_target_valid,
    output wire [     `IPR_WIN_W-1:0] look_previous,
    output wire [    `IPR_T256_W-1:0] look_previous_len,
    output wire                       look_previous_valid
);

  localparam NBIN = 2048;
  localparam NSET = 3;
  // bitmaps are read as 64-bit groups first, then as a bit a cycle later
  localparam GROUP = 64;

  reg [NBIN-1:0] start_bits_reg[0:NSET-1];
  reg [NBIN-1:0] end_bits_reg[0:NSET-1];
  integer set;
  integer lane;

  // window boundaries, one pair of bitmaps per profile set
  always @(posedge clk) begin
    for (set = 0; set < NSET; set = set + 1) begin
      if (clear && clear_set == set[1:0]) begin
        start_bits_reg[set] <= {NBIN{1'b0}};
        end_bits_reg[set]   <= {NBIN{1'b0}};
      end else if (mark_valid && mark_set == set[1:0]) begin
        start_bits_reg[set][mark_start] <= 1'b1;
        if (!mark_wide) begin
          end_bits_reg[set][mark_end] <= 1'b1;
        end
      end
    end
  end

  // set 3 does not exist and reads as set 2
  function automatic [GROUP-1:0] start_group;
    input [1:0] group_set;
    input [4:0] group;
    begin
      case (group_set)
        2'd0: start_group = start_bits_reg[0][{group, 6'd0}+:GROUP];
        2'd1: start_group = start_bits_reg[1][{group, 6'd0}+:GROUP];
        default: start_group = start_bits_reg[2][{group, 6'd0}+:GROUP];
      endcase
    end
  endfunction

  function automatic [GROUP-1:0] end_group;
    input [1:0] group_set;
    input [4:0] group;
    begin
      case (group_set)
        2'd0: end_group = end_bits_reg[0][{group, 6'd0}+:GROUP];
        2'd1: end_group = end_bits_reg[1][{group, 6'd0}+:GROUP];
        default: end_group = end_bits_reg[2][{group, 6'd0}+:GROUP];
      endcase
    end
  endfunction

  // a window owns its first bin if no earlier window of the profile starts there
  reg owner_valid_reg;
  reg [1:0] owner_set_reg;
  reg [`IPR_WIN_W-1:0] owner_index_reg;
  reg [`IPR_WIN_W-1:0] owner_id_reg;
  reg [`IPR_PROF_BIN_W-1:0] owner_start_reg;
  reg [`IPR_PROF_BIN_W-1:0] owner_end_reg;
  reg [`IPR_T256_W-1:0] owner_pos_reg;
  reg [`IPR_T256_W-1:0] owner_len_reg;
  reg [`IPR_GAP_W-1:0] owner_gap_after_reg;
  reg [`IPR_GAP_W-1:0] owner_gap_before_reg;
  reg owner_wide_reg;
  reg [GROUP-1:0] owner_group_reg;
  reg [GROUP-1:0] owner_end_group_reg;
  reg forward_reg;
  reg [`IPR_WIN_W-1:0] forward_id_reg;

  wire [3:0] mark_shift = mark_log2n - 4'd2;
  wire [`IPR_PROF_BIN_W-1:0] mark_mask = (11'd1 << mark_shift) - 11'd1;
  wire [`IPR_PROF_BIN_W-1:0] mark_shifted = owner_start_reg >> mark_shift;
  wire [1:0] mark_quarter = mark_shifted[1:0];
  wire [8:0] mark_offset = owner_start_reg[8:0] & mark_mask[8:0];
  wire mark_first = owner_valid_reg && !owner_group_reg[owner_start_reg[5:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_reg <= 1'b0;
    end else begin
      owner_valid_reg <= mark_valid;
    end
  end

  // the first window of a bin is written one cycle after its mark, so a
  // second window on the same bin in the next cycle takes its owner directly
  always @(posedge clk) begin
    owner_set_reg        <= mark_set;
    owner_index_reg      <= mark_index;
    owner_id_reg         <= mark_id;
    owner_start_reg      <= mark_start;
    owner_end_reg        <= mark_end;
    owner_pos_reg        <= mark_pos;
    owner_len_reg        <= mark_len;
    owner_gap_after_reg  <= mark_gap_after;
    owner_gap_before_reg <= mark_gap_before;
    owner_wide_reg       <= mark_wide;
    owner_group_reg      <= start_group(mark_set, mark_start[10:6]);
    owner_end_group_reg  <= end_group(mark_set, mark_end[10:6]);
    forward_reg          <= mark_first && (owner_set_reg == mark_set) &&
        (owner_start_reg == mark_start);
    forward_id_reg       <= owner_id_reg;
  end

  // end maps: owner of every first bin, one map per set. Preparation reads
  // and writes its own set in one clock, so these are two-port arrays, with
  // eight bins a word and a byte enable a bin.
  localparam END_WORDS = NBIN / 8;
  wire [`IPR_WIN_W-1:0] end_map_data[0:3];
  reg [1:0] look_set_reg;

  genvar index;
  generate
    for (index = 0; index < NSET; index = index + 1) begin : g_end_map
      wire prep_read = mark_valid && (mark_set == index);
      wire end_read = prep_read || (look_en && look_set == index);
      wire [`IPR_PROF_BIN_W-1:0] end_bin = prep_read ? mark_start : look_end;
      wire end_write = mark_first && (owner_set_reg == index);
      wire [63:0] end_word;
      reg [2:0] end_byte_reg;

      ipr_ram_dp #(
          .DEPTH(END_WORDS),
          .WIDTH(64),
          .BYTES(1)
      ) u_end_map (
          .clk    (clk),
          .wr_en  ({7'd0, end_write} << owner_start_reg[2:0]),
          .wr_addr(owner_start_reg[10:3]),
          .wr_data({8{owner_id_reg}}),
          .rd_en  (end_read),
          .rd_addr(end_bin[10:3]),
          .rd_data(end_word)
      );

      always @(posedge clk) begin
        if (end_read) begin
          end_byte_reg <= end_bin[2:0];
        end
      end

      assign end_map_data[index] = end_word[8*end_byte_reg+:8];
    end
  endgenerate

  assign end_map_data[3] = 8'd0;

  wire [`IPR_WIN_W-1:0] previous_owner = end_map_data[owner_set_reg];
  wire [`IPR_WIN_W-1:0] owner = mark_first ? owner_id_reg : forward_reg ? forward_id_reg : previous_owner;

  // window list in preparation order, with the owner of the first bin, one
  // bank a set because preparation and the window phase never share a set
  wire [LIST_W-1:0] list_bank_data[0:3];
  reg [1:0] list_bank_reg;

  generate
    for (index = 0; index < NSET; index = index + 1) begin : g_list
      wire list_write = owner_valid_reg && (owner_set_reg == index);
      wire list_read = list_rd_en && (list_rd_set == index);

      ipr_ram_sp #(
          .DEPTH(256),
          .WIDTH(LIST_W),
          .SHAPE("256x128")
      ) u_list (
          .clk(clk),
          .en(list_write || list_read),
          .we(list_write),
          .addr(list_write ? owner_index_reg : list_rd_index),
          .wdata({
            owner_id_reg,
            owner,
            owner_start_reg,
            owner_end_reg,
            owner_pos_reg,
            owner_len_reg,
            owner_gap_after_reg,
            owner_gap_before_reg,
            owner_wide_reg
          }),
          .rdata(list_bank_data[index])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (list_rd_en) begin
      list_bank_reg <= list_rd_set;
    end
  end

  assign list_bank_data[3] = {LIST_W{1'b0}};
  assign list_rd_data = list_bank_data[list_bank_reg];

  // back maps: the lowest window of N < L that ends at each bin, with its
  // length, one map per set. Only bins set in the end bitmap hold an entry.
  localparam BACK_W = `IPR_WIN_W + `IPR_T256_W;
  wire back_first = owner_valid_reg && !owner_wide_reg && !owner_end_group_reg[owner_end_reg[5:0]];
  wire [BACK_W-1:0] back_data[0:3];

  generate
    for (index = 0; index < NSET; index = index + 1) begin : g_back
      wire back_write = back_first && (owner_set_reg == index);
      wire back_read = look_en && (look_set == index);

      ipr_ram_sp #(
          .DEPTH(NBIN),
          .WIDTH(BACK_W),
          .SHAPE("2048x39")
      ) u_back (
          .clk(clk),
          .en(back_write || back_read),
          .we(back_write),
          .addr(back_write ? owner_end_reg : look_start),
          .wdata({owner_id_reg, owner_len_reg}),
          .rdata(back_data[index])
      );
    end
  endgenerate

  assign back_data[3] = {BACK_W{1'b0}};

  // lookups of the window phase: owner and start bit at the end bin, back
  // map entry and end bit at the first bin
  reg [GROUP-1:0] look_group_reg;
  reg [5:0] look_low_reg;
  reg [GROUP-1:0] look_back_group_reg;
  reg [5:0] look_back_low_reg;

  always @(posedge clk) begin
    if (look_en) begin
      look_set_reg        <= look_set;
      look_group_reg      <= start_group(look_set, look_end[10:6]);
      look_low_reg        <= look_end[5:0];
      look_back_group_reg <= end_group(look_set, look_start[10:6]);
      look_back_low_reg   <= look_start[5:0];
    end
  end

  assign look_target         = end_map_data[look_set_reg];
  assign look_target_valid   = look_group_reg[look_low_reg];
  assign look_previous       = back_data[look_set_reg][BACK_W-1-:`IPR_WIN_W];
  assign look_previous_len   = back_data[look_set_reg][`IPR_T256_W-1:0];
  assign look_previous_valid = look_back_group_reg[look_back_low_reg];

  // lane lookups of the pass: group at the read, bit and owner two cycles later
  wire [3:0] lane_shift = lane_log2n - 4'd2;
  reg [`IPR_PROF_BIN_W-1:0] read_bin[0:3];
  reg r1_valid_reg;
  reg [1:0] r1_set_reg;
  reg [8:0] r1_word_reg;
  reg [GROUP-1:0] r1_start_group_reg[0:3];
  reg [GROUP-1:0] r1_end_group_reg[0:3];
  reg [3:0] r2_boundary_reg;
  reg [3:0] r2_start_reg;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      read_bin[lane] = ({9'd0, lane[1:0]} << lane_shift) | {2'd0, lane_word};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= lane_valid;
    end
  end

  always @(posedge clk) begin
    r1_set_reg  <= lane_set;
    r1_word_reg <= lane_word;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      r1_start_group_reg[lane] <= start_group(lane_set, read_bin[lane][10:6]);
      r1_end_group_reg[lane] <= end_group(lane_set, read_bin[lane][10:6]);
      r2_start_reg[lane] <= r1_start_group_reg[lane][r1_word_reg[5:0]];
      r2_boundary_reg[lane] <= r1_start_group_reg[lane][r1_word_reg[5:0]] |
          r1_end_group_reg[lane][r1_word_reg[5:0]];
    end
  end

  // owner maps, one bank a quarter and set. Preparation writes the set it
  // prepares and the lanes read the set being scanned, never the same one.
  wire [`IPR_WIN_W-1:0] owner_bank_data[0:15];
  reg [1:0] r2_set_reg;

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_set_reg <= r1_set_reg;
    end
  end

  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_map
      for (index = 0; index < NSET; index = index + 1) begin : g_set
        wire map_write = mark_first && (mark_quarter == quarter) && (owner_set_reg == index);
        wire map_read = r1_valid_reg && (r1_set_reg == index);

        ipr_ram_sp #(
            .DEPTH(512),
            .WIDTH(8),
            .SHAPE("512x8")
        ) u_map (
            .clk  (clk),
            .en   (map_write || map_read),
            .we   (map_write),
            .addr (map_write ? mark_offset : r1_word_reg),
            .wdata(owner_id_reg),
            .rdata(owner_bank_data[4*quarter+index])
        );
      end

      assign owner_bank_data[4*quarter+3] = 8'd0;
      assign lane_owner[8*quarter+:8] = owner_bank_data[{quarter[1:0], r2_set_reg}];
    end
  endgenerate

  assign lane_boundary = r2_boundary_reg;
  assign lane_owned    = r2_start_reg;

  wire unused_ok = &{1'b0, mark_shifted[10:2], mark_mask[10:9]};

endmodule
