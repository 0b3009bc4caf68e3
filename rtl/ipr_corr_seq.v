`include "ipr_defs.vh"

module ipr_corr_seq #(
    parameter TW      = `IPR_TAG_W,
    parameter CXW     = `IPR_CX_W,
    parameter ADDR_W  = `IPR_SPEC_ADDR_W,
    parameter SHIFT_W = `IPR_SHIFT_W
) (
    input wire clk,
    input wire rst_n,

    // spectrum complete
    input wire                     sx_valid,
    input wire [           TW-1:0] sx_tag,
    input wire [`IPR_STREAM_W-1:0] sx_stream,
    input wire                     sx_half,
    input wire                     sx_double,
    input wire                     sx_first,
    input wire [    8*SHIFT_W-1:0] sx_shift,
    input wire [   `IPR_EXP_W-1:0] sx_exp,

    // residual shifts and end of cancellation
    input wire                     cx_sh_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // shifts arrive only while the sequencer waits on the occasion, which the checker asserts
    input wire [           TW-1:0] cx_sh_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `IPR_FO_W-1:0] cx_sh_fo,
    input wire [`IPR_STREAM_W-1:0] cx_sh_stream,
    input wire [      SHIFT_W-1:0] cx_sh_value,
    input wire                     cx_done_valid,
    input wire [           TW-1:0] cx_done_tag,

    // context read
    output wire [ TW-1:0] cr_rd_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header carries every field of the occasion, few of them are read here
    input  wire [CXW-1:0] cr_rd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // root requests
    output wire                        rg_req_valid,
    input  wire                        rg_req_ready,
    output wire [              TW-1:0] rg_req_tag,
    output wire [`IPR_ROOT_SLOT_W-1:0] rg_req_root,
    output wire [    `IPR_LCODE_W-1:0] rg_req_lcode,

    // final profile storage
    input  wire [`IPR_NPROF-1:0] pb_busy,
    output reg                   rsv_valid,
    output reg  [`IPR_NPROF-1:0] rsv_mask,

    // issued profiles
    output wire                        pr_valid,
    input  wire                        pr_ready,
    output wire [              TW-1:0] pr_tag,
    output wire                        pr_occ_last,
    output wire                        pr_search_end,
    output wire                        pr_pass,
    output wire                        pr_double,
    output wire                        pr_half,
    output wire [          ADDR_W-1:0] pr_base,
    output wire [      `IPR_BIN_W-1:0] pr_bin,
    output wire [                 1:0] pr_offset,
    output wire [         SHIFT_W-1:0] pr_shift,
    output wire [      `IPR_EXP_W-1:0] pr_exp,
    output wire                        pr_last_stream,
    output wire                        pr_first_stream,
    output wire [   `IPR_STREAM_W-1:0] pr_stream,
    output wire [  `IPR_PB_SLOT_W-1:0] pr_slot,
    output wire [`IPR_ROOT_SLOT_W-1:0] pr_root,
    output wire [       `IPR_FO_W-1:0] pr_fo,
    output wire [  `IPR_SEQ_LEN_W-1:0] pr_seq_len,
    output wire [`IPR_OCC_WORDS_W-1:0] pr_words,
    output wire [ `IPR_FFT_LOG2_W-1:0] pr_log2m,
    output wire [ `IPR_FFT_LOG2_W-1:0] pr_log2n
);

  localparam BW = `IPR_BIN_W;
  localparam EW = `IPR_EXP_W;

  // sequencer states
  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_TAG = 3'd1;
  localparam [2:0] SEQ_LOAD = 3'd2;
  localparam [2:0] SEQ_RUN = 3'd3;
  localparam [2:0] SEQ_WAIT = 3'd4;

  integer                     i;

  reg     [              2:0] seq_state_reg;
  reg                         cur_entry_reg;
  reg                         pass_reg;
  reg     [     `IPR_K_W-1:0] k_reg;
  reg                         done_seen_reg;

  // occasion entries, one per store half
  reg     [         2*TW-1:0] ent_tag_reg;
  reg     [              1:0] ent_double_reg;
  reg     [             15:0] ent_ready_reg;
  reg     [2*8*8*SHIFT_W-1:0] ent_shift_reg;
  reg     [       2*8*EW-1:0] ent_exp_reg;

  wire                        sx_entry = sx_double ? 1'b0 : sx_half;
  wire                        occasion_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_ready_reg <= 16'd0;
    end else begin
      if (sx_valid) begin
        if (sx_first) begin
          ent_ready_reg[sx_entry*8+:8] <= 8'd1 << sx_stream;
        end else begin
          ent_ready_reg[sx_entry*8+sx_stream] <= 1'b1;
        end
      end
      if (occasion_end) begin
        ent_ready_reg[cur_entry_reg*8+:8] <= 8'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (sx_valid) begin
      ent_tag_reg[sx_entry*TW+:TW] <= sx_tag;
      ent_double_reg[sx_entry] <= sx_double;
      ent_shift_reg[(sx_entry*8+sx_stream)*8*SHIFT_W+:8*SHIFT_W] <= sx_shift;
      ent_exp_reg[(sx_entry*8+sx_stream)*EW+:EW] <= sx_exp;
    end
    if (cx_sh_valid) begin
      ent_shift_reg[((cur_entry_reg*8+cx_sh_stream)*8+cx_sh_fo)*SHIFT_W+:SHIFT_W] <= cx_sh_value;
    end
  end

  // queue levels that the entry rules make redundant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] order_count;
  wire       order_ready;
  wire [1:0] read_queue_count;
  wire [1:0] root_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // occasions in arrival order
  wire       order_valid;
  wire       order_head;
  wire       order_pop = (seq_state_reg == SEQ_IDLE) && order_valid;

  ipr_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sx_valid && sx_first),
      .in_ready (order_ready),
      .in_data  (sx_entry),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // sequencer
  reg [    `IPR_LCODE_W-1:0] lcode_reg;
  reg [  `IPR_SEQ_LEN_W-1:0] seq_len_reg;
  reg [`IPR_OCC_WORDS_W-1:0] group_words_reg;
  reg [ `IPR_FFT_LOG2_W-1:0] log2m_reg;
  reg [ `IPR_FFT_LOG2_W-1:0] log2n_reg;
  reg [ `IPR_FDM_LOG2_W-1:0] fdm_log2_reg;
  reg [    `IPR_NROOT_W-1:0] nroot_reg;
  reg [    `IPR_SMASK_W-1:0] smask_reg;
  reg [            8*BW-1:0] bins_reg;
  reg                        double_reg;
  reg [   `IPR_STREAM_W-1:0] first_stream_reg;
  reg [   `IPR_STREAM_W-1:0] last_stream_reg;
  reg [       `IPR_FO_W-1:0] group_f_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] group_r_reg;
  reg [       `IPR_FO_W-1:0] fo_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] root_reg;
  reg [  `IPR_PB_SLOT_W-1:0] slot_reg;
  reg [   `IPR_STREAM_W-1:0] stream_reg;

  assign cr_rd_tag = ent_tag_reg[cur_entry_reg*TW+:TW];

  wire [ `IPR_LCODE_W-1:0] hdr_lcode = cr_rd_hdr[`IPR_CX_LCODE];
  wire [ `IPR_SMASK_W-1:0] hdr_smask = cr_rd_hdr[`IPR_CX_SMASK];
  reg  [`IPR_STREAM_W-1:0] hdr_first_stream;
  reg  [`IPR_STREAM_W-1:0] hdr_last_stream;
  always @(*) begin
    hdr_first_stream = 3'd0;
    hdr_last_stream  = 3'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (hdr_smask[i]) begin
        hdr_first_stream = i[2:0];
      end
    end
    for (i = 0; i < 8; i = i + 1) begin
      if (hdr_smask[i]) begin
        hdr_last_stream = i[2:0];
      end
    end
  end

  reg [  `IPR_SEQ_LEN_W-1:0] hdr_seq_len;
  reg [`IPR_OCC_WORDS_W-1:0] hdr_group_words;
  always @(*) begin
    case (hdr_lcode)
      `IPR_L_139: begin
        hdr_seq_len     = 11'd139;
        hdr_group_words = 9'd36;
      end
      `IPR_L_571: begin
        hdr_seq_len     = 11'd571;
        hdr_group_words = 9'd144;
      end
      `IPR_L_839: begin
        hdr_seq_len     = 11'd839;
        hdr_group_words = 9'd211;
      end
      default: begin
        hdr_seq_len     = 11'd1151;
        hdr_group_words = 9'd289;
      end
    endcase
  end

  // next stream of the mask above the current one
  reg [`IPR_STREAM_W-1:0] next_stream;
  always @(*) begin
    next_stream = stream_reg;
    for (i = 7; i >= 0; i = i - 1) begin
      if (smask_reg[i] && (i > stream_reg)) begin
        next_stream = i[2:0];
      end
    end
  end

  wire [3:0] fdm_count = 4'd1 << fdm_log2_reg;
  wire [5:0] group_last_slot = 6'd32 >> (log2m_reg - 4'd8);
  wire last_root = ({1'b0, root_reg} == nroot_reg - 7'd1);
  wire last_fo = (fo_reg == fdm_count[2:0] - 3'd1);
  wire last_profile = last_root && last_fo;
  wire last_in_group = last_profile || ({1'b0, slot_reg} == group_last_slot - 6'd1);
  wire on_last_stream = (stream_reg == last_stream_reg);
  wire on_first_stream = (stream_reg == first_stream_reg);

  // blocks of 64 words that the slot's final profile covers
  wire [3:0] block_log2 = log2m_reg - 4'd8;
  wire [`IPR_NPROF-1:0] slot_blocks = ((32'd1 << (32'd1 << block_log2)) - 32'd1) << ({27'd0, slot_reg} << block_log2);

  // issue one profile
  wire read_queue_ready;
  wire rg_queue_ready;
  wire spectrum_ready = ent_ready_reg[cur_entry_reg*8+stream_reg];
  wire storage_ready = !on_last_stream || ((pb_busy & slot_blocks) == 32'd0);
  wire issue = (seq_state_reg == SEQ_RUN) && spectrum_ready && storage_ready && read_queue_ready
        && rg_queue_ready;

  // an occasion with cancellation runs the loop nest twice, with the
  // canceller's phase between the passes
  wire cancel = (k_reg != {`IPR_K_W{1'b0}});
  wire pass_end = issue && on_last_stream && last_profile;
  wire search_end = pass_end && cancel && !pass_reg;
  wire cur_done = cx_done_valid && (cx_done_tag == ent_tag_reg[cur_entry_reg*TW+:TW]);
  wire second_start = (seq_state_reg == SEQ_WAIT) && (done_seen_reg || cur_done);

  assign occasion_end = pass_end && !search_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg <= SEQ_IDLE;
      cur_entry_reg <= 1'b0;
      pass_reg      <= 1'b0;
      done_seen_reg <= 1'b0;
      rsv_valid     <= 1'b0;
    end else begin
      rsv_valid <= issue && on_last_stream;
      if (seq_state_reg == SEQ_LOAD) begin
        done_seen_reg <= 1'b0;
      end else if (cur_done && !pass_reg) begin
        done_seen_reg <= 1'b1;
      end
      case (seq_state_reg)
        SEQ_IDLE: begin
          if (order_valid) begin
            cur_entry_reg <= order_head;
            seq_state_reg <= SEQ_TAG;
          end
        end
        SEQ_TAG: begin
          seq_state_reg <= SEQ_LOAD;
        end
        SEQ_LOAD: begin
          pass_reg      <= 1'b0;
          seq_state_reg <= SEQ_RUN;
        end
        SEQ_RUN: begin
          if (search_end) begin
            seq_state_reg <= SEQ_WAIT;
          end else if (occasion_end) begin
            seq_state_reg <= SEQ_IDLE;
          end
        end
        SEQ_WAIT: begin
          if (second_start) begin
            pass_reg      <= 1'b1;
            seq_state_reg <= SEQ_RUN;
          end
        end
        default: begin
          seq_state_reg <= SEQ_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    rsv_mask <= slot_blocks;
    if (seq_state_reg == SEQ_LOAD) begin
      lcode_reg <= hdr_lcode;
      seq_len_reg <= hdr_seq_len;
      group_words_reg <= hdr_group_words;
      log2m_reg <= cr_rd_hdr[`IPR_CX_IFFT_LOG2];
      log2n_reg <= cr_rd_hdr[`IPR_CX_FFT_LOG2];
      fdm_log2_reg <= cr_rd_hdr[`IPR_CX_FDM_LOG2];
      nroot_reg <= cr_rd_hdr[`IPR_CX_NROOT];
      k_reg <= cr_rd_hdr[`IPR_CX_K];
      smask_reg <= hdr_smask;
      bins_reg <= {
        cr_rd_hdr[`IPR_CX_BIN7],
        cr_rd_hdr[`IPR_CX_BIN6],
        cr_rd_hdr[`IPR_CX_BIN5],
        cr_rd_hdr[`IPR_CX_BIN4],
        cr_rd_hdr[`IPR_CX_BIN3],
        cr_rd_hdr[`IPR_CX_BIN2],
        cr_rd_hdr[`IPR_CX_BIN1],
        cr_rd_hdr[`IPR_CX_BIN0]
      };
      double_reg <= ent_double_reg[cur_entry_reg];
      first_stream_reg <= hdr_first_stream;
      last_stream_reg <= hdr_last_stream;
      group_f_reg <= 3'd0;
      group_r_reg <= 6'd0;
      fo_reg <= 3'd0;
      root_reg <= 6'd0;
      slot_reg <= 5'd0;
      stream_reg <= hdr_first_stream;
    end else if (second_start) begin
      group_f_reg <= 3'd0;
      group_r_reg <= 6'd0;
      fo_reg <= 3'd0;
      root_reg <= 6'd0;
      slot_reg <= 5'd0;
      stream_reg <= first_stream_reg;
    end else if (issue) begin
      if (!last_in_group) begin
        slot_reg <= slot_reg + 5'd1;
        if (last_root) begin
          root_reg <= 6'd0;
          fo_reg   <= fo_reg + 3'd1;
        end else begin
          root_reg <= root_reg + 6'd1;
        end
      end else if (!on_last_stream) begin
        stream_reg <= next_stream;
        slot_reg   <= 5'd0;
        fo_reg     <= group_f_reg;
        root_reg   <= group_r_reg;
      end else begin
        stream_reg <= first_stream_reg;
        slot_reg   <= 5'd0;
        if (last_root) begin
          root_reg    <= 6'd0;
          fo_reg      <= fo_reg + 3'd1;
          group_r_reg <= 6'd0;
          group_f_reg <= fo_reg + 3'd1;
        end else begin
          root_reg    <= root_reg + 6'd1;
          group_r_reg <= root_reg + 6'd1;
          group_f_reg <= fo_reg;
        end
      end
    end
  end

  // profile parameters at issue
  wire [BW-1:0] fo_bin = bins_reg[fo_reg*BW+:BW];
  wire [SHIFT_W-1:0] fo_shift = ent_shift_reg[((cur_entry_reg*8+stream_reg)*8+fo_reg)*SHIFT_W+:SHIFT_W];
  wire [EW-1:0] stream_exp = ent_exp_reg[(cur_entry_reg*8+stream_reg)*EW+:EW];
  wire [EW+1:0] in_exp_wide = {{2{stream_exp[EW-1]}}, stream_exp} - {{(EW - SHIFT_W + 2) {1'b0}}, fo_shift}
        + {{(EW + 1) {1'b0}}, 1'b1};
  reg [EW-1:0] in_exp;
  always @(*) begin
    if (!in_exp_wide[EW+1] && (in_exp_wide[EW:EW-1] != 2'b00)) begin
      in_exp = {1'b0, {(EW - 1) {1'b1}}};
    end else if (in_exp_wide[EW+1] && (in_exp_wide[EW:EW-1] != 2'b11)) begin
      in_exp = {1'b1, {(EW - 1) {1'b0}}};
    end else begin
      in_exp = in_exp_wide[EW-1:0];
    end
  end

  // store location of the occasion's spectrum
  wire [`IPR_FO_W-1:0] fo_local = double_reg ? (fo_reg & (fdm_count[3:1] - 3'd1)) : fo_reg;
  wire fo_half = double_reg ? ((fo_reg >> (fdm_log2_reg - 2'd1)) != 3'd0) : cur_entry_reg;
  wire [ADDR_W-1:0] fo_base = fo_local * group_words_reg;
  wire [BW-1:0] fft_mask = ({{(BW - 1) {1'b0}}, 1'b1} << log2n_reg) - 1'b1;
  wire [BW-1:0] group_bin = {fo_bin[BW-1:2], 2'b00} & fft_mask;

  // read descriptor fields
  // issued profile fields
  localparam P_TAG = 0;
  localparam P_OCC_LAST = P_TAG + TW;
  localparam P_SEARCH_END = P_OCC_LAST + 1;
  localparam P_PASS = P_SEARCH_END + 1;
  localparam P_DOUBLE = P_PASS + 1;
  localparam P_HALF = P_DOUBLE + 1;
  localparam P_BASE = P_HALF + 1;
  localparam P_BIN = P_BASE + ADDR_W;
  localparam P_OFFSET = P_BIN + BW;
  localparam P_SHIFT = P_OFFSET + 2;
  localparam P_EXP = P_SHIFT + SHIFT_W;
  localparam P_LAST_STREAM = P_EXP + EW;
  localparam P_FIRST_STREAM = P_LAST_STREAM + 1;
  localparam P_STREAM = P_FIRST_STREAM + 1;
  localparam P_SLOT = P_STREAM + 3;
  localparam P_ROOT = P_SLOT + 5;
  localparam P_FO = P_ROOT + 6;
  localparam P_SEQ_LEN = P_FO + 3;
  localparam P_WORDS = P_SEQ_LEN + 11;
  localparam P_LOG2M = P_WORDS + 9;
  localparam P_LOG2N = P_LOG2M + 4;
  localparam PRQ_W = P_LOG2N + 4;

  wire [PRQ_W-1:0] prq_in = {
    log2n_reg,
    log2m_reg,
    group_words_reg,
    seq_len_reg,
    fo_reg,
    root_reg,
    slot_reg,
    stream_reg,
    on_first_stream,
    on_last_stream,
    in_exp,
    fo_shift,
    fo_bin[1:0],
    group_bin,
    fo_base,
    fo_half,
    double_reg,
    pass_reg,
    search_end,
    occasion_end,
    ent_tag_reg[cur_entry_reg*TW+:TW]
  };
  wire [PRQ_W-1:0] prq_out;

  ipr_fifo #(
      .WIDTH(PRQ_W),
      .DEPTH(2)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (read_queue_ready),
      .in_data  (prq_in),
      .out_valid(pr_valid),
      .out_ready(pr_ready),
      .out_data (prq_out),
      .count    (read_queue_count)
  );

  assign pr_tag          = prq_out[P_TAG+:TW];
  assign pr_occ_last     = prq_out[P_OCC_LAST];
  assign pr_search_end   = prq_out[P_SEARCH_END];
  assign pr_pass         = prq_out[P_PASS];
  assign pr_double       = prq_out[P_DOUBLE];
  assign pr_half         = prq_out[P_HALF];
  assign pr_base         = prq_out[P_BASE+:ADDR_W];
  assign pr_bin          = prq_out[P_BIN+:BW];
  assign pr_offset       = prq_out[P_OFFSET+:2];
  assign pr_shift        = prq_out[P_SHIFT+:SHIFT_W];
  assign pr_exp          = prq_out[P_EXP+:EW];
  assign pr_last_stream  = prq_out[P_LAST_STREAM];
  assign pr_first_stream = prq_out[P_FIRST_STREAM];
  assign pr_stream       = prq_out[P_STREAM+:3];
  assign pr_slot         = prq_out[P_SLOT+:5];
  assign pr_root         = prq_out[P_ROOT+:6];
  assign pr_fo           = prq_out[P_FO+:3];
  assign pr_seq_len      = prq_out[P_SEQ_LEN+:11];
  assign pr_words        = prq_out[P_WORDS+:9];
  assign pr_log2m        = prq_out[P_LOG2M+:4];
  assign pr_log2n        = prq_out[P_LOG2N+:4];

  // root requests
  wire [TW+8-1:0] rgq_out;

  ipr_fifo #(
      .WIDTH(TW + 8),
      .DEPTH(2)
  ) u_root_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (rg_queue_ready),
      .in_data  ({ent_tag_reg[cur_entry_reg*TW+:TW], root_reg, lcode_reg}),
      .out_valid(rg_req_valid),
      .out_ready(rg_req_ready),
      .out_data (rgq_out),
      .count    (root_queue_count)
  );

  assign rg_req_tag   = rgq_out[8+:TW];
  assign rg_req_root  = rgq_out[7:2];
  assign rg_req_lcode = rgq_out[1:0];

endmodule
