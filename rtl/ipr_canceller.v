`include "ipr_defs.vh"

module ipr_canceller #(
    parameter DW      = `IPR_FFT_OUT_W,
    parameter RW      = `IPR_ROOT_W,
    parameter ADDR_W  = `IPR_SPEC_ADDR_W,
    parameter SHIFT_W = `IPR_SHIFT_W
) (
    input wire clk,
    input wire rst_n,

    // context header
    output wire [`IPR_TAG_W-1:0] cx_rd_tag,
    input  wire [ `IPR_HX_W-1:0] cx_rd_hdr,

    // first search of the occasion has left the store
    input wire                  cf_valid,
    input wire [`IPR_TAG_W-1:0] cf_tag,

    // selection slots
    input  wire                        sel_valid,
    output wire                        sel_ready,
    input  wire [      `IPR_TAG_W-1:0] sel_tag,
    input  wire [       `IPR_FO_W-1:0] sel_fo,
    input  wire [ `IPR_SEL_SLOT_W-1:0] sel_slot,
    input  wire                        sel_hit,
    input  wire [`IPR_ROOT_SLOT_W-1:0] sel_root,
    input  wire [   `IPR_POS256_W-1:0] sel_pos,
    input  wire                        sel_last,

    // root sequences
    output wire                        rg_req_valid,
    input  wire                        rg_req_ready,
    output wire [      `IPR_TAG_W-1:0] rg_req_tag,
    output wire [`IPR_ROOT_SLOT_W-1:0] rg_req_root,
    output wire [    `IPR_LCODE_W-1:0] rg_req_lcode,
    input  wire                        rg_valid,
    output wire                        rg_ready,
    input  wire [            8*RW-1:0] rg_data,
    input  wire                        rg_last,

    // store reads, data five clocks after the ports
    output reg                      st_rd_en,
    output reg                      st_rd_half,
    output reg  [`IPR_STREAM_W-1:0] st_rd_stream,
    output reg  [       ADDR_W-1:0] st_rd_addr,
    input  wire [       4*2*DW-1:0] st_rd_data,

    // store writes
    output reg  [              3:0] st_wr_en,
    output reg                      st_wr_half,
    output reg  [`IPR_STREAM_W-1:0] st_wr_stream,
    output wire [     4*ADDR_W-1:0] st_wr_addr,
    output reg  [       4*2*DW-1:0] st_wr_data,

    // fresh normalisation shifts
    output reg                      sh_valid,
    output wire [   `IPR_TAG_W-1:0] sh_tag,
    output reg  [    `IPR_FO_W-1:0] sh_fo,
    output reg  [`IPR_STREAM_W-1:0] sh_stream,
    output reg  [      SHIFT_W-1:0] sh_value,

    // occasion done
    output reg                  done_valid,
    output reg [`IPR_TAG_W-1:0] done_tag
);

  localparam TW = `IPR_TAG_W;
  localparam SW = `IPR_STREAM_W;
  localparam FW = `IPR_FO_W;
  localparam BW = `IPR_BIN_W;
  localparam WORD_W = `IPR_OCC_WORDS_W;
  localparam POS_W = `IPR_POS256_W;
  localparam ROOT_W = `IPR_ROOT_SLOT_W;
  localparam SEL_W = FW + `IPR_SEL_SLOT_W;
  localparam SEQ_W = SEL_W + 1;
  localparam BUF_DEPTH = 289;
  localparam BUF_AW = 9;
  // a stream is read again only once its new estimate has been written
  localparam REUSE_GAP = 15;

  // selection slots by (frequency occasion, slot)
  reg              sel_hit_reg [0:(1<<SEL_W)-1];
  reg [ROOT_W-1:0] sel_root_reg[0:(1<<SEL_W)-1];
  reg [ POS_W-1:0] sel_pos_reg [0:(1<<SEL_W)-1];

  localparam S_IDLE = 3'd0;
  localparam S_TAG = 3'd1;
  localparam S_HDR = 3'd2;
  localparam S_INIT = 3'd3;
  localparam S_RUN = 3'd4;

  reg [2:0] state_reg;
  reg sel_done_reg;
  reg cf_seen_reg;
  reg [TW-1:0] tag_reg;
  reg reading_reg;

  wire sel_take = sel_valid && sel_ready;
  wire          trigger = (state_reg == S_IDLE) &&
      (sel_done_reg || (sel_take && sel_last)) && (cf_seen_reg || cf_valid);
  // the last write reaches the banks two clocks after the ports
  localparam DONE_DELAY = 3;
  reg  [DONE_DELAY-1:0] done_delay_reg;
  wire                  active = (state_reg == S_INIT) || (state_reg == S_RUN);

  assign sel_ready = (state_reg == S_IDLE) && !sel_done_reg;
  assign cx_rd_tag = tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      sel_done_reg <= 1'b0;
      cf_seen_reg  <= 1'b0;
      done_valid   <= 1'b0;
    end else begin
      done_valid <= done_delay_reg[DONE_DELAY-1];
      case (state_reg)
        S_IDLE: begin
          if (trigger) begin
            state_reg    <= S_TAG;
            sel_done_reg <= 1'b0;
            cf_seen_reg  <= 1'b0;
          end else begin
            if (sel_take && sel_last) begin
              sel_done_reg <= 1'b1;
            end
            if (cf_valid) begin
              cf_seen_reg <= 1'b1;
            end
          end
        end
        S_TAG:  state_reg <= S_HDR;
        S_HDR:  state_reg <= S_INIT;
        S_INIT: state_reg <= S_RUN;
        default: begin
          if (done_delay_reg[DONE_DELAY-1]) begin
            state_reg <= S_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (sel_take) begin
      sel_hit_reg[{sel_fo, sel_slot}]  <= sel_hit;
      sel_root_reg[{sel_fo, sel_slot}] <= sel_root;
      sel_pos_reg[{sel_fo, sel_slot}]  <= sel_pos;
      tag_reg                          <= sel_tag;
    end else if (cf_valid && (state_reg == S_IDLE)) begin
      tag_reg <= cf_tag;
    end
    if (done_delay_reg[DONE_DELAY-1]) begin
      done_tag <= tag_reg;
    end
  end

  // occasion header
  reg [`IPR_LCODE_W-1:0] lcode_reg;
  reg [             1:0] fdm_log2_reg;
  reg [             3:0] ifft_log2_reg;
  reg [             3:0] fft_log2_reg;
  reg [             7:0] smask_reg;
  reg [    `IPR_K_W-1:0] k_reg;
  reg                    half_reg;
  reg                    double_reg;
  reg [        8*BW-1:0] bins_reg;

  always @(posedge clk) begin
    if (state_reg == S_HDR) begin
      lcode_reg     <= cx_rd_hdr[`IPR_HX_LCODE];
      fdm_log2_reg  <= cx_rd_hdr[`IPR_HX_FDM_LOG2];
      ifft_log2_reg <= cx_rd_hdr[`IPR_HX_IFFT_LOG2];
      fft_log2_reg  <= cx_rd_hdr[`IPR_HX_FFT_LOG2];
      smask_reg     <= cx_rd_hdr[`IPR_HX_SMASK];
      k_reg         <= cx_rd_hdr[`IPR_HX_K];
      half_reg      <= cx_rd_hdr[`IPR_HX_HALF];
      double_reg    <= cx_rd_hdr[`IPR_HX_DOUBLE];
      bins_reg      <= cx_rd_hdr[`IPR_HX_BINS];
    end
  end

  // length constants
  reg [`IPR_SEQ_LEN_W-1:0] seq_len;
  reg [        WORD_W-1:0] words;
  reg [               3:0] len_bits;
  reg [              23:0] recip;

  always @(*) begin
    case (lcode_reg)
      `IPR_L_139: begin
        seq_len  = 11'd139;
        words    = 9'd36;
        len_bits = 4'd8;
        recip    = 24'd15449523;
      end
      `IPR_L_571: begin
        seq_len  = 11'd571;
        words    = 9'd144;
        len_bits = 4'd10;
        recip    = 24'd15043668;
      end
      `IPR_L_839: begin
        seq_len  = 11'd839;
        words    = 9'd211;
        len_bits = 4'd10;
        recip    = 24'd10238301;
      end
      default: begin
        seq_len  = 11'd1151;
        words    = 9'd289;
        len_bits = 4'd11;
        recip    = 24'd14926038;
      end
    endcase
  end

  wire    [      3:0] fdm_count = 4'd1 << fdm_log2_reg;
  wire    [   FW-1:0] last_fo = fdm_count[FW-1:0] - 1'b1;
  wire    [   FW-1:0] half_fo = fdm_count[FW:1];
  wire    [SEQ_W-1:0] seq_total = {2'b00, fdm_count} * {3'b000, k_reg};
  wire    [   BW-1:0] fft_mask = ({{(BW - 1) {1'b0}}, 1'b1} << fft_log2_reg) - 1'b1;

  reg     [   SW-1:0] first_stream;
  integer             i;
  always @(*) begin
    first_stream = {SW{1'b0}};
    for (i = 7; i >= 0; i = i - 1) begin
      if (smask_reg[i]) begin
        first_stream = i[SW-1:0];
      end
    end
  end

  // root requests, one a (frequency occasion, slot)
  reg [   FW-1:0] req_fo_reg;
  reg [      1:0] req_slot_reg;
  reg [SEQ_W-1:0] req_count_reg;

  assign rg_req_valid = active && (req_count_reg < seq_total);
  assign rg_req_tag = tag_reg;
  // an empty slot asks for root slot 0 so that it takes the same time
  assign rg_req_root  = sel_hit_reg[{req_fo_reg, req_slot_reg}] ?
      sel_root_reg[{req_fo_reg, req_slot_reg}] : {ROOT_W{1'b0}};
  assign rg_req_lcode = lcode_reg;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      req_fo_reg    <= {FW{1'b0}};
      req_slot_reg  <= 2'd0;
      req_count_reg <= {SEQ_W{1'b0}};
    end else if (rg_req_valid && rg_req_ready) begin
      req_count_reg <= req_count_reg + 1'b1;
      if ({1'b0, req_slot_reg} == k_reg - 1'b1) begin
        req_slot_reg <= 2'd0;
        req_fo_reg   <= req_fo_reg + 1'b1;
      end else begin
        req_slot_reg <= req_slot_reg + 1'b1;
      end
    end
  end

  // references, written in sequence order and released by their last pass
  reg  [    FW-1:0] ref_fo_reg;
  reg  [       1:0] ref_slot_reg;
  reg  [ SEQ_W-1:0] ref_cmd_count_reg;
  reg  [ SEQ_W-1:0] ref_done_reg;
  reg  [  WORD_W:0] ref_words_reg;
  reg  [ SEQ_W-1:0] rel_seq_reg;
  reg  [  WORD_W:0] rel_word_reg;
  reg  [  WORD_W:0] step_limit;

  wire              ref_cmd_valid = active && (ref_cmd_count_reg < seq_total);
  wire              ref_cmd_ready;
  wire [       1:0] ref_offset = bins_reg[ref_fo_reg*BW+:2];
  wire [ SEQ_W-1:0] step_seq = ref_cmd_count_reg - 1'b1;
  wire [ SEQ_W-1:0] rel_next = rel_seq_reg + {{(SEQ_W - 2) {1'b0}}, 2'd2};
  wire              buf_wr_valid;
  wire              buf_wr_last;
  wire [WORD_W-1:0] buf_wr_word;
  wire [  8*RW-1:0] buf_wr_data;

  always @(*) begin
    if (step_seq < rel_next) begin
      step_limit = {1'b0, words};
    end else if (step_seq == rel_next) begin
      step_limit = rel_word_reg;
    end else begin
      step_limit = {(WORD_W + 1) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      ref_fo_reg        <= {FW{1'b0}};
      ref_slot_reg      <= 2'd0;
      ref_cmd_count_reg <= {SEQ_W{1'b0}};
      ref_done_reg      <= {SEQ_W{1'b0}};
      ref_words_reg     <= {(WORD_W + 1) {1'b0}};
    end else begin
      if (ref_cmd_valid && ref_cmd_ready) begin
        ref_cmd_count_reg <= ref_cmd_count_reg + 1'b1;
        if ({1'b0, ref_slot_reg} == k_reg - 1'b1) begin
          ref_slot_reg <= 2'd0;
          ref_fo_reg   <= ref_fo_reg + 1'b1;
        end else begin
          ref_slot_reg <= ref_slot_reg + 1'b1;
        end
      end
      if (buf_wr_valid) begin
        if (buf_wr_last) begin
          ref_done_reg  <= ref_done_reg + 1'b1;
          ref_words_reg <= {(WORD_W + 1) {1'b0}};
        end else begin
          ref_words_reg <= {1'b0, buf_wr_word} + 1'b1;
        end
      end
    end
  end

  ipr_canc_ref #(
      .POS_W (POS_W),
      .RW    (RW),
      .WORD_W(WORD_W)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_words    (words),
      .cfg_ifft_log2(ifft_log2_reg),
      .cmd_valid    (ref_cmd_valid),
      .cmd_ready    (ref_cmd_ready),
      .cmd_pos      (sel_pos_reg[{ref_fo_reg, ref_slot_reg}]),
      .cmd_offset   (ref_offset),
      .step_limit   (step_limit),
      .rg_valid     (rg_valid),
      .rg_ready     (rg_ready),
      .rg_data      (rg_data),
      .buf_wr_valid (buf_wr_valid),
      .buf_wr_last  (buf_wr_last),
      .buf_wr_word  (buf_wr_word),
      .buf_wr_data  (buf_wr_data)
  );

  // two references side by side, one array a side, so that no write mask
  // fans out to every macro of the buffer
  wire buf_wr_side0 = buf_wr_valid && !ref_done_reg[0];
  wire buf_wr_side1 = buf_wr_valid && ref_done_reg[0];
  wire buf_rd_en;
  wire [BUF_AW-1:0] buf_rd_addr;
  wire [16*RW-1:0] buf_rd_data;

  ipr_ram_dp #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(8 * RW),
      .AW   (BUF_AW)
  ) u_ref_buf0 (
      .clk    (clk),
      .wr_en  (buf_wr_side0),
      .wr_addr(buf_wr_word),
      .wr_data(buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data[8*RW-1:0])
  );

  ipr_ram_dp #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(8 * RW),
      .AW   (BUF_AW)
  ) u_ref_buf1 (
      .clk    (clk),
      .wr_en  (buf_wr_side1),
      .wr_addr(buf_wr_word),
      .wr_data(buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data[16*RW-1:8*RW])
  );

  // read loop: frequency occasion, pass, stream, word
  reg [      FW-1:0] fo_reg;
  reg [`IPR_K_W-1:0] pass_reg;
  reg [      SW-1:0] stream_reg;
  reg [  WORD_W-1:0] word_reg;
  reg [   SEQ_W-1:0] seq_base_reg;
  reg [  ADDR_W-1:0] base_reg;
  reg [      BW-1:0] group_reg;
  reg [      SW-1:0] hold_stream_reg;
  reg                res_side_reg;
  reg [         3:0] hold_count_reg;

  reg [      SW-1:0] next_stream;
  always @(*) begin
    next_stream = stream_reg;
    for (i = 7; i >= 0; i = i - 1) begin
      if (smask_reg[i] && (i > stream_reg)) begin
        next_stream = i[SW-1:0];
      end
    end
  end

  wire last_word = (word_reg == words - 1'b1);
  wire last_stream = (next_stream == stream_reg);
  wire last_pass = (pass_reg == k_reg);
  wire final_fo = (fo_reg == last_fo);
  wire sub_pass = (pass_reg != {`IPR_K_W{1'b0}});
  wire est_pass = !last_pass;
  wire [SEQ_W-1:0] est_seq = seq_base_reg + {{(SEQ_W - `IPR_K_W) {1'b0}}, pass_reg};
  wire [1:0] fo_offset = bins_reg[fo_reg*BW+:2];
  wire fo_half = double_reg ? (fo_reg >= half_fo) : half_reg;

  wire ref_ready = (ref_done_reg > est_seq) ||
      ((ref_done_reg == est_seq) && (ref_words_reg > {1'b0, word_reg}));
  reg [7:0] dirty_reg;
  wire held = (word_reg == {WORD_W{1'b0}}) && (dirty_reg[stream_reg] ||
      ((stream_reg == hold_stream_reg) && (hold_count_reg != 4'd0)));
  wire rd_go = reading_reg && (!est_pass || ref_ready) && !held;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg    <= 1'b0;
      hold_count_reg <= 4'd0;
    end else begin
      if (state_reg == S_INIT) begin
        reading_reg <= 1'b1;
      end else if (rd_go && last_word && last_stream && last_pass && final_fo) begin
        reading_reg <= 1'b0;
      end
      if (rd_go && last_word) begin
        hold_count_reg <= REUSE_GAP - 1;
      end else if (hold_count_reg != 4'd0) begin
        hold_count_reg <= hold_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_INIT) begin
      fo_reg          <= {FW{1'b0}};
      pass_reg        <= {`IPR_K_W{1'b0}};
      word_reg        <= {WORD_W{1'b0}};
      seq_base_reg    <= {SEQ_W{1'b0}};
      base_reg        <= {ADDR_W{1'b0}};
      hold_stream_reg <= {SW{1'b0}};
    end else if (state_reg == S_RUN && rd_go) begin
      if (last_word) begin
        word_reg        <= {WORD_W{1'b0}};
        hold_stream_reg <= stream_reg;
        if (last_stream && last_pass) begin
          pass_reg     <= {`IPR_K_W{1'b0}};
          fo_reg       <= fo_reg + 1'b1;
          seq_base_reg <= seq_base_reg + {{(SEQ_W - `IPR_K_W) {1'b0}}, k_reg};
          if (double_reg && (fo_reg + 1'b1 == half_fo)) begin
            base_reg <= {ADDR_W{1'b0}};
          end else begin
            base_reg <= base_reg + {{(ADDR_W - WORD_W) {1'b0}}, words};
          end
        end else if (last_stream) begin
          pass_reg <= pass_reg + 1'b1;
        end
      end else begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  // stream and bin group of the next read
  wire stream_start = (state_reg == S_INIT) || (state_reg == S_RUN && rd_go && last_word);
  wire [FW-1:0] start_fo = (state_reg == S_INIT) ? {FW{1'b0}} :
      ((last_stream && last_pass) ? fo_reg + 1'b1 : fo_reg);
  wire [BW-3:0] start_group = bins_reg[start_fo*BW+2+:BW-2];

  always @(posedge clk) begin
    if (state_reg == S_INIT) begin
      stream_reg <= first_stream;
    end else if (state_reg == S_RUN && rd_go && last_word) begin
      stream_reg <= last_stream ? first_stream : next_stream;
    end
    if (stream_start) begin
      group_reg <= {start_group, 2'b00} & fft_mask;
    end else if (rd_go) begin
      group_reg <= (group_reg + {{(BW - 3) {1'b0}}, 3'd4}) & fft_mask;
    end
  end

  // lanes that hold elements of the frequency occasion
  reg [ 3:0] lanes;
  reg [12:0] lane_pos;
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      lane_pos = {2'b00, word_reg, 2'b00} + i[12:0];
      lanes[i] = (lane_pos >= {11'd0, fo_offset}) &&
          (lane_pos < {2'b00, seq_len} + {11'd0, fo_offset});
    end
  end

  reg [1:0] quarter;
  always @(*) begin
    case (fft_log2_reg)
      4'd11:   quarter = group_reg[10:9];
      4'd12:   quarter = group_reg[11:10];
      default: quarter = group_reg[12:11];
    endcase
  end

  // read pipeline, data returns six clocks after rd_go
  localparam ST_LAT = 5;
  localparam A_QUARTER = 0;
  localparam A_LANES = A_QUARTER + 2;
  localparam A_FIRST = A_LANES + 4;
  localparam A_LAST = A_FIRST + 1;
  localparam A_SUB = A_LAST + 1;
  localparam A_EST = A_SUB + 1;
  localparam A_HIT = A_EST + 1;
  localparam A_SHIFT = A_HIT + 1;
  localparam A_STREAM = A_SHIFT + 1;
  localparam A_WORD = A_STREAM + SW;
  localparam A_SIDE_SUB = A_WORD + WORD_W;
  localparam A_SIDE_EST = A_SIDE_SUB + 1;
  localparam A_SIDE_RES = A_SIDE_EST + 1;
  localparam A_RELEASE = A_SIDE_RES + 1;
  localparam A_W = A_RELEASE + 1;

  reg [ST_LAT:0] a_valid_reg;
  reg [(ST_LAT+1)*A_W-1:0] a_reg;

  wire [ADDR_W-1:0] rd_addr = base_reg + {{(ADDR_W - WORD_W) {1'b0}}, word_reg};
  wire est_hit = sel_hit_reg[{fo_reg, pass_reg[1:0]}];

  wire [A_W-1:0] a0 = {
    sub_pass && last_stream,
    res_side_reg,
    est_seq[0],
    !est_seq[0],
    word_reg,
    stream_reg,
    last_pass,
    est_pass && est_hit,
    est_pass,
    sub_pass,
    last_word,
    word_reg == {WORD_W{1'b0}},
    lanes,
    quarter
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rd_en    <= 1'b0;
      a_valid_reg <= {(ST_LAT + 1) {1'b0}};
    end else begin
      st_rd_en    <= rd_go;
      a_valid_reg <= {a_valid_reg[ST_LAT-1:0], rd_go};
    end
  end

  always @(posedge clk) begin
    st_rd_half   <= fo_half;
    st_rd_stream <= stream_reg;
    st_rd_addr   <= rd_addr;
    a_reg        <= {a_reg[ST_LAT*A_W-1:0], a0};
  end

  // reference read, one clock ahead of the store data
  wire [A_W-1:0] a4 = a_reg[(ST_LAT-1)*A_W+:A_W];
  assign buf_rd_en   = a_valid_reg[ST_LAT-1];
  assign buf_rd_addr = a4[A_WORD+:WORD_W];

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      rel_seq_reg  <= {SEQ_W{1'b0}};
      rel_word_reg <= {(WORD_W + 1) {1'b0}};
    end else if (buf_rd_en && a4[A_RELEASE]) begin
      if (a4[A_LAST]) begin
        rel_seq_reg  <= rel_seq_reg + 1'b1;
        rel_word_reg <= {(WORD_W + 1) {1'b0}};
      end else begin
        rel_word_reg <= {1'b0, a4[A_WORD+:WORD_W]} + 1'b1;
      end
    end
  end

  // subtraction, estimate, write back and shift
  wire [    A_W-1:0] a5 = a_reg[ST_LAT*A_W+:A_W];
  wire [   8*RW-1:0] ref_side0 = buf_rd_data[8*RW-1:0];
  wire [   8*RW-1:0] ref_side1 = buf_rd_data[16*RW-1:8*RW];

  wire               res_valid;
  wire               res_side;
  wire [ WORD_W-1:0] res_word;
  wire [        3:0] res_en;
  wire [ 4*2*DW-1:0] res_data;
  wire               shift_valid;
  wire [SHIFT_W-1:0] shift_value;

  ipr_canc_update #(
      .DW     (DW),
      .RW     (RW),
      .WORD_W (WORD_W),
      .SHIFT_W(SHIFT_W)
  ) u_update (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_recip   (recip),
      .cfg_len_bits(len_bits),
      .in_valid    (a_valid_reg[ST_LAT]),
      .in_data     (st_rd_data),
      .in_ref_sub  (a5[A_SIDE_SUB] ? ref_side1 : ref_side0),
      .in_ref_est  (a5[A_SIDE_EST] ? ref_side1 : ref_side0),
      .in_quarter  (a5[A_QUARTER+:2]),
      .in_lanes    (a5[A_LANES+:4]),
      .in_first    (a5[A_FIRST]),
      .in_last     (a5[A_LAST]),
      .in_sub      (a5[A_SUB]),
      .in_est      (a5[A_EST]),
      .in_hit      (a5[A_HIT]),
      .in_shift    (a5[A_SHIFT]),
      .in_side     (a5[A_SIDE_RES]),
      .in_stream   (a5[A_STREAM+:SW]),
      .in_word     (a5[A_WORD+:WORD_W]),
      .res_valid   (res_valid),
      .res_side    (res_side),
      .res_word    (res_word),
      .res_en      (res_en),
      .res_data    (res_data),
      .shift_valid (shift_valid),
      .shift_value (shift_value)
  );

  // residual words of two stream passes
  localparam RES_W = 4 + 4 * 2 * DW;
  localparam RES_AW = 10;

  wire [RES_AW-1:0] res_wr_addr = (res_side ? BUF_DEPTH[RES_AW-1:0] : {RES_AW{1'b0}}) +
      {{(RES_AW - WORD_W) {1'b0}}, res_word};
  wire res_rd_en;
  wire [RES_AW-1:0] res_rd_addr;
  wire [RES_W-1:0] res_rd_data;

  ipr_ram_dp #(
      .DEPTH(2 * BUF_DEPTH),
      .WIDTH(RES_W),
      .AW   (RES_AW)
  ) u_res_buf (
      .clk    (clk),
      .wr_en  (res_valid),
      .wr_addr(res_wr_addr),
      .wr_data({res_en, res_data}),
      .rd_en  (res_rd_en),
      .rd_addr(res_rd_addr),
      .rd_data(res_rd_data)
  );

  // write-back of a stream pass, beside the reads of the next stream
  wire              post = (state_reg == S_RUN) && rd_go && last_word && sub_pass;

  reg               job_valid_reg;
  reg               job_side_reg;
  reg               job_half_reg;
  reg               job_shift_reg;
  reg               job_final_reg;
  reg  [    SW-1:0] job_stream_reg;
  reg  [    FW-1:0] job_fo_reg;
  reg  [ADDR_W-1:0] job_base_reg;

  reg               eng_active_reg;
  reg  [WORD_W-1:0] eng_word_reg;
  reg               eng_side_reg;
  reg               eng_half_reg;
  reg               eng_shift_reg;
  reg               eng_final_reg;
  reg  [    SW-1:0] eng_stream_reg;
  reg  [    FW-1:0] eng_fo_reg;
  reg  [ADDR_W-1:0] eng_base_reg;

  wire              eng_end = eng_active_reg && (eng_word_reg == words - 1'b1);
  wire              eng_start = job_valid_reg && (!eng_active_reg || eng_end);

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      job_valid_reg  <= 1'b0;
      eng_active_reg <= 1'b0;
      res_side_reg   <= 1'b0;
    end else begin
      if (post) begin
        job_valid_reg <= 1'b1;
        res_side_reg  <= !res_side_reg;
      end else if (eng_start) begin
        job_valid_reg <= 1'b0;
      end
      if (eng_start) begin
        eng_active_reg <= 1'b1;
      end else if (eng_end) begin
        eng_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (post) begin
      job_side_reg   <= res_side_reg;
      job_half_reg   <= fo_half;
      job_shift_reg  <= last_pass;
      job_final_reg  <= last_pass && final_fo && last_stream;
      job_stream_reg <= stream_reg;
      job_fo_reg     <= fo_reg;
      job_base_reg   <= base_reg;
    end
    if (eng_start) begin
      eng_word_reg   <= {WORD_W{1'b0}};
      eng_side_reg   <= job_side_reg;
      eng_half_reg   <= job_half_reg;
      eng_shift_reg  <= job_shift_reg;
      eng_final_reg  <= job_final_reg;
      eng_stream_reg <= job_stream_reg;
      eng_fo_reg     <= job_fo_reg;
      eng_base_reg   <= job_base_reg;
    end else if (eng_active_reg) begin
      eng_word_reg <= eng_word_reg + 1'b1;
    end
  end

  assign res_rd_en = eng_active_reg;
  assign res_rd_addr = (eng_side_reg ? BUF_DEPTH[RES_AW-1:0] : {RES_AW{1'b0}}) +
      {{(RES_AW - WORD_W) {1'b0}}, eng_word_reg};

  // w1: residual word read, w2: on the store ports
  reg              w1_valid_reg;
  reg              w1_last_reg;
  reg              w1_half_reg;
  reg              w1_shift_reg;
  reg              w1_final_reg;
  reg [    SW-1:0] w1_stream_reg;
  reg [    FW-1:0] w1_fo_reg;
  reg [ADDR_W-1:0] w1_addr_reg;
  reg              w2_last_reg;
  reg              w2_shift_reg;
  reg              w2_final_reg;
  reg [    FW-1:0] w2_fo_reg;
  reg [ADDR_W-1:0] wr_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg   <= 1'b0;
      w2_last_reg    <= 1'b0;
      st_wr_en       <= 4'd0;
      sh_valid       <= 1'b0;
      done_delay_reg <= {DONE_DELAY{1'b0}};
    end else begin
      w1_valid_reg   <= eng_active_reg;
      w2_last_reg    <= w1_valid_reg && w1_last_reg;
      st_wr_en       <= w1_valid_reg ? res_rd_data[RES_W-1:RES_W-4] : 4'd0;
      sh_valid       <= w2_last_reg && w2_shift_reg;
      done_delay_reg <= {done_delay_reg[DONE_DELAY-2:0], w2_last_reg && w2_final_reg};
    end
  end

  always @(posedge clk) begin
    w1_last_reg   <= eng_end;
    w1_half_reg   <= eng_half_reg;
    w1_shift_reg  <= eng_shift_reg;
    w1_final_reg  <= eng_final_reg;
    w1_stream_reg <= eng_stream_reg;
    w1_fo_reg     <= eng_fo_reg;
    w1_addr_reg   <= eng_base_reg + {{(ADDR_W - WORD_W) {1'b0}}, eng_word_reg};
    w2_shift_reg  <= w1_shift_reg;
    w2_final_reg  <= w1_final_reg;
    w2_fo_reg     <= w1_fo_reg;
    st_wr_half    <= w1_half_reg;
    st_wr_stream  <= w1_stream_reg;
    wr_addr_reg   <= w1_addr_reg;
    st_wr_data    <= res_rd_data[4*2*DW-1:0];
    sh_stream     <= st_wr_stream;
    sh_fo         <= w2_fo_reg;
    if (shift_valid) begin
      sh_value <= shift_value;
    end
  end

  assign st_wr_addr = {4{wr_addr_reg}};
  assign sh_tag = tag_reg;

  // a stream is read again only after the write-back of its last pass
  always @(posedge clk) begin
    if (!rst_n || !active) begin
      dirty_reg <= 8'd0;
    end else begin
      if (post) begin
        dirty_reg[stream_reg] <= 1'b1;
      end
      if (w1_valid_reg && w1_last_reg) begin
        dirty_reg[w1_stream_reg] <= 1'b0;
      end
    end
  end

  wire unused_ok = &{1'b0, rg_last, a5[A_RELEASE]};

endmodule
