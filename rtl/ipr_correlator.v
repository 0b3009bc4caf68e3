`include "ipr_defs.vh"

module ipr_correlator #(
    parameter TW      = `IPR_TAG_W,
    parameter CXW     = `IPR_CX_W,
    parameter DW      = `IPR_FFT_OUT_W,
    parameter ADDR_W  = 10,
    parameter SHIFT_W = 5
) (
    input wire clk,
    input wire rst_n,

    // spectrum complete
    input wire                  sx_valid,
    input wire [        TW-1:0] sx_tag,
    input wire [           2:0] sx_stream,
    input wire                  sx_half,
    input wire                  sx_double,
    input wire                  sx_first,
    input wire [ 8*SHIFT_W-1:0] sx_shift,
    input wire [`IPR_EXP_W-1:0] sx_exp,

    // spectrum half released
    output reg rel_valid,
    output reg rel_half,
    output reg rel_double,

    // context read
    output wire [ TW-1:0] cr_rd_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header carries every field of the occasion, few of them are read here
    input  wire [CXW-1:0] cr_rd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // spectrum store reads, two-cycle latency
    output reg               st_rd_en,
    output reg               st_rd_half,
    output reg  [       2:0] st_rd_stream,
    output reg  [ADDR_W-1:0] st_rd_addr,
    input  wire [4*2*DW-1:0] st_rd_data,

    // root sequences
    output wire                     rg_req_valid,
    input  wire                     rg_req_ready,
    output wire [           TW-1:0] rg_req_tag,
    output wire [              5:0] rg_req_root,
    output wire [              1:0] rg_req_lcode,
    input  wire                     rg_valid,
    output wire                     rg_ready,
    input  wire [8*`IPR_ROOT_W-1:0] rg_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats are counted from the length code, and the checker compares rg_last
    input  wire                     rg_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // final profile storage
    input  wire [31:0] pb_busy,
    output reg         rsv_valid,
    output reg  [31:0] rsv_mask,

    // inverse transform output
    output wire                  ix_valid,
    output wire [      8*DW-1:0] ix_data,
    output wire [      4*13-1:0] ix_index,
    output wire                  ix_first,
    output wire                  ix_last,
    output wire [           3:0] ix_log2n,
    output wire [`IPR_EXP_W-1:0] ix_exp,
    output wire [        TW-1:0] ix_tag,
    output wire [           2:0] ix_fo,
    output wire [           5:0] ix_root,
    output wire [           4:0] ix_slot,
    output wire                  ix_first_stream,
    output wire                  ix_last_stream,
    output wire                  ix_pf_last
);

  localparam BW = `IPR_BIN_W;
  localparam EW = `IPR_EXP_W;
  localparam RW = `IPR_ROOT_W;
  localparam META_W = TW + 3 + 6 + 5 + 3;
  localparam PROD_DEPTH = 16;
  localparam RG_DEPTH = 8;

  // sequencer states
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_TAG = 2'd1;
  localparam [1:0] SEQ_LOAD = 2'd2;
  localparam [1:0] SEQ_RUN = 2'd3;

  integer                     i;

  reg     [              1:0] seq_state_reg;
  reg                         cur_entry_reg;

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
  end

  // queue levels and ready flags that the credit and entry rules make redundant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] order_count;
  wire       order_ready;
  wire [1:0] read_queue_count;
  wire [1:0] root_queue_count;
  wire [3:0] root_beat_count;
  wire [4:0] product_count;
  wire       product_ready;
  wire [2:0] job_count;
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
  reg [     1:0] lcode_reg;
  reg [    10:0] seq_len_reg;
  reg [     8:0] group_words_reg;
  reg [     3:0] log2m_reg;
  reg [     3:0] log2n_reg;
  reg [     1:0] fdm_log2_reg;
  reg [     6:0] nroot_reg;
  reg [     7:0] smask_reg;
  reg [8*BW-1:0] bins_reg;
  reg            double_reg;
  reg [     2:0] first_stream_reg;
  reg [     2:0] last_stream_reg;
  reg [     2:0] group_f_reg;
  reg [     5:0] group_r_reg;
  reg [     2:0] fo_reg;
  reg [     5:0] root_reg;
  reg [     4:0] slot_reg;
  reg [     2:0] stream_reg;

  assign cr_rd_tag = ent_tag_reg[cur_entry_reg*TW+:TW];

  wire [1:0] hdr_lcode = cr_rd_hdr[`IPR_CX_LCODE];
  wire [7:0] hdr_smask = cr_rd_hdr[`IPR_CX_SMASK];
  reg  [2:0] hdr_first_stream;
  reg  [2:0] hdr_last_stream;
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

  reg [10:0] hdr_seq_len;
  reg [ 8:0] hdr_group_words;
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
  reg [2:0] next_stream;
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
  wire [31:0] slot_blocks = ((32'd1 << (32'd1 << block_log2)) - 32'd1) << ({27'd0, slot_reg} << block_log2);

  // issue one profile
  wire read_queue_ready;
  wire rg_queue_ready;
  wire spectrum_ready = ent_ready_reg[cur_entry_reg*8+stream_reg];
  wire storage_ready = !on_last_stream || ((pb_busy & slot_blocks) == 32'd0);
  wire issue = (seq_state_reg == SEQ_RUN) && spectrum_ready && storage_ready && read_queue_ready
        && rg_queue_ready;

  assign occasion_end = issue && on_last_stream && last_profile;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg <= SEQ_IDLE;
      cur_entry_reg <= 1'b0;
      rsv_valid     <= 1'b0;
    end else begin
      rsv_valid <= issue && on_last_stream;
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
          seq_state_reg <= SEQ_RUN;
        end
        SEQ_RUN: begin
          if (occasion_end) begin
            seq_state_reg <= SEQ_IDLE;
          end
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
  wire [2:0] fo_local = double_reg ? (fo_reg & (fdm_count[3:1] - 3'd1)) : fo_reg;
  wire fo_half = double_reg ? ((fo_reg >> (fdm_log2_reg - 2'd1)) != 3'd0) : cur_entry_reg;
  wire [ADDR_W-1:0] fo_base = fo_local * group_words_reg;
  wire [BW-1:0] fft_mask = ({{(BW - 1) {1'b0}}, 1'b1} << log2n_reg) - 1'b1;
  wire [BW-1:0] group_bin = {fo_bin[BW-1:2], 2'b00} & fft_mask;

  // read descriptor fields
  localparam D_TAG = 0;
  localparam D_PF_LAST = D_TAG + TW;
  localparam D_OCC_LAST = D_PF_LAST + 1;
  localparam D_DOUBLE = D_OCC_LAST + 1;
  localparam D_HALF = D_DOUBLE + 1;
  localparam D_BASE = D_HALF + 1;
  localparam D_BIN = D_BASE + ADDR_W;
  localparam D_OFFSET = D_BIN + BW;
  localparam D_SHIFT = D_OFFSET + 2;
  localparam D_EXP = D_SHIFT + SHIFT_W;
  localparam D_LAST_STREAM = D_EXP + EW;
  localparam D_FIRST_STREAM = D_LAST_STREAM + 1;
  localparam D_STREAM = D_FIRST_STREAM + 1;
  localparam D_SLOT = D_STREAM + 3;
  localparam D_ROOT = D_SLOT + 5;
  localparam D_FO = D_ROOT + 6;
  localparam D_SEQ_LEN = D_FO + 3;
  localparam D_WORDS = D_SEQ_LEN + 11;
  localparam D_LOG2M = D_WORDS + 9;
  localparam D_LOG2N = D_LOG2M + 4;
  localparam RDQ_W = D_LOG2N + 4;

  wire [RDQ_W-1:0] rdq_in = {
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
    last_profile && on_last_stream,
    last_root,
    ent_tag_reg[cur_entry_reg*TW+:TW]
  };
  wire [RDQ_W-1:0] rdq_out;
  wire rdq_valid;
  wire rdq_pop;

  ipr_fifo #(
      .WIDTH(RDQ_W),
      .DEPTH(2)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (read_queue_ready),
      .in_data  (rdq_in),
      .out_valid(rdq_valid),
      .out_ready(rdq_pop),
      .out_data (rdq_out),
      .count    (read_queue_count)
  );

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

  // root beats
  wire [8*RW-1:0] rg_head;
  wire            rg_head_valid;
  wire            rg_pop;

  ipr_fifo #(
      .WIDTH(8 * RW),
      .DEPTH(RG_DEPTH)
  ) u_root_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rg_valid),
      .in_ready (rg_ready),
      .in_data  (rg_data),
      .out_valid(rg_head_valid),
      .out_ready(rg_pop),
      .out_data (rg_head),
      .count    (root_beat_count)
  );

  // read engine
  reg               rd_active_reg;
  reg  [ RDQ_W-1:0] rd_desc_reg;
  reg  [       8:0] rd_group_reg;
  reg  [    BW-1:0] rd_bin_reg;
  reg  [       4:0] credit_reg;
  wire              job_queue_ready;
  wire              prod_pop;

  wire [       3:0] rd_log2n = rd_desc_reg[D_LOG2N+:4];
  wire [       8:0] rd_words = rd_desc_reg[D_WORDS+:9];
  wire [    BW-1:0] rd_mask = ({{(BW - 1) {1'b0}}, 1'b1} << rd_log2n) - 1'b1;
  wire [ADDR_W-1:0] rd_base = rd_desc_reg[D_BASE+:ADDR_W];
  wire              rd_half = rd_desc_reg[D_HALF];
  wire              rd_double = rd_desc_reg[D_DOUBLE];
  wire              rd_occ_last = rd_desc_reg[D_OCC_LAST];
  wire [       2:0] rd_stream = rd_desc_reg[D_STREAM+:3];

  wire              rd_producing = (rd_group_reg != 9'd0);
  wire              rd_credit_ok = (credit_reg != PROD_DEPTH[4:0]);
  wire              rd_go = rd_active_reg && (!rd_producing || (rg_head_valid && rd_credit_ok));
  wire              rd_done = rd_go && (rd_group_reg == rd_words - 9'd1);
  wire              rd_start = rdq_valid && job_queue_ready && (!rd_active_reg || rd_done);

  assign rdq_pop = rd_start;
  assign rg_pop  = rd_go && rd_producing;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_active_reg <= 1'b0;
      credit_reg    <= 5'd0;
    end else begin
      if (rd_start) begin
        rd_active_reg <= 1'b1;
      end else if (rd_done) begin
        rd_active_reg <= 1'b0;
      end
      if (rg_pop && !prod_pop) begin
        credit_reg <= credit_reg + 5'd1;
      end else if (!rg_pop && prod_pop) begin
        credit_reg <= credit_reg - 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_start) begin
      rd_desc_reg  <= rdq_out;
      rd_group_reg <= 9'd0;
      rd_bin_reg   <= rdq_out[D_BIN+:BW];
    end else if (rd_go) begin
      rd_group_reg <= rd_group_reg + 9'd1;
      rd_bin_reg   <= (rd_bin_reg + {{(BW - 3) {1'b0}}, 3'd4}) & rd_mask;
    end
  end

  // read pipeline, data returns in a3
  localparam A_QUARTER = 0;
  localparam A_OFFSET = A_QUARTER + 2;
  localparam A_SHIFT = A_OFFSET + 2;
  localparam A_INDEX = A_SHIFT + SHIFT_W;
  localparam A_SEQ_LEN = A_INDEX + 11;
  localparam A_HALF = A_SEQ_LEN + 11;
  localparam A_DOUBLE = A_HALF + 1;
  localparam A_ROOT = A_DOUBLE + 1;
  localparam A_W = A_ROOT + 8 * RW;

  reg a1_valid_reg;
  reg a1_produce_reg;
  reg a1_release_reg;
  reg [A_W-1:0] a1_reg;
  reg a2_valid_reg;
  reg a2_produce_reg;
  reg a2_release_reg;
  reg [A_W-1:0] a2_reg;
  reg a3_valid_reg;
  reg a3_produce_reg;
  reg a3_release_reg;
  reg [A_W-1:0] a3_reg;


  reg [1:0] rd_quarter;
  always @(*) begin
    case (rd_log2n)
      4'd11:   rd_quarter = rd_bin_reg[10:9];
      4'd12:   rd_quarter = rd_bin_reg[11:10];
      default: rd_quarter = rd_bin_reg[12:11];
    endcase
  end

  wire [A_W-1:0] a0 = {
    rg_head,
    rd_double,
    rd_half,
    rd_desc_reg[D_SEQ_LEN+:11],
    rd_group_reg - 9'd1,
    2'b00,
    rd_desc_reg[D_SHIFT+:SHIFT_W],
    rd_desc_reg[D_OFFSET+:2],
    rd_quarter
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rd_en       <= 1'b0;
      a1_valid_reg   <= 1'b0;
      a1_produce_reg <= 1'b0;
      a1_release_reg <= 1'b0;
      a2_valid_reg   <= 1'b0;
      a2_produce_reg <= 1'b0;
      a2_release_reg <= 1'b0;
      a3_valid_reg   <= 1'b0;
      a3_produce_reg <= 1'b0;
      a3_release_reg <= 1'b0;
    end else begin
      st_rd_en       <= rd_go;
      a1_valid_reg   <= rd_go;
      a1_produce_reg <= rd_go && rd_producing;
      a1_release_reg <= rd_done && rd_occ_last;
      a2_valid_reg   <= a1_valid_reg;
      a2_produce_reg <= a1_produce_reg;
      a2_release_reg <= a1_release_reg;
      a3_valid_reg   <= a2_valid_reg;
      a3_produce_reg <= a2_produce_reg;
      a3_release_reg <= a2_release_reg;
    end
  end

  always @(posedge clk) begin
    st_rd_half   <= rd_half;
    st_rd_stream <= rd_stream;
    st_rd_addr   <= rd_base + {{(ADDR_W - 9) {1'b0}}, rd_group_reg};
    a1_reg       <= a0;
    a2_reg       <= a1_reg;
    a3_reg       <= a2_reg;
  end

  // the half is free once its last read has left the banks
  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
    end else begin
      rel_valid <= a3_release_reg;
    end
  end

  always @(posedge clk) begin
    rel_half   <= a3_reg[A_HALF];
    rel_double <= a3_reg[A_DOUBLE];
  end

  // undo the sub-bank rotation, then realign to element groups
  wire    [       1:0] a3_quarter = a3_reg[A_QUARTER+:2];
  wire    [       1:0] a3_offset = a3_reg[A_OFFSET+:2];
  wire    [      10:0] a3_index = a3_reg[A_INDEX+:11];
  wire    [      10:0] a3_seq_len = a3_reg[A_SEQ_LEN+:11];
  reg     [4*2*DW-1:0] group_data;
  reg     [4*2*DW-1:0] prev_data_reg;
  reg     [4*2*DW-1:0] elements;
  reg     [       2:0] pos;
  reg     [       1:0] bank;
  integer              j;
  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      bank = j[1:0] + a3_quarter;
      group_data[j*2*DW+:2*DW] = st_rd_data[bank*2*DW+:2*DW];
    end
    for (j = 0; j < 4; j = j + 1) begin
      pos = {1'b0, a3_offset} + j[2:0];
      if ((a3_index + j[10:0]) >= a3_seq_len) begin
        elements[j*2*DW+:2*DW] = {2 * DW{1'b0}};
      end else if (pos[2]) begin
        elements[j*2*DW+:2*DW] = group_data[pos[1:0]*2*DW+:2*DW];
      end else begin
        elements[j*2*DW+:2*DW] = prev_data_reg[pos[1:0]*2*DW+:2*DW];
      end
    end
  end

  always @(posedge clk) begin
    if (a3_valid_reg) begin
      prev_data_reg <= group_data;
    end
  end

  // p3: realigned elements
  reg               p3_valid_reg;
  reg [ 4*2*DW-1:0] p3_elements_reg;
  reg [SHIFT_W-1:0] p3_shift_reg;
  reg [   8*RW-1:0] p3_root_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= a3_produce_reg;
    end
  end

  always @(posedge clk) begin
    p3_elements_reg <= elements;
    p3_shift_reg    <= a3_reg[A_SHIFT+:SHIFT_W];
    p3_root_reg     <= a3_reg[A_ROOT+:8*RW];
  end

  // normalisation and conjugate multiply
  wire            prod_push;
  wire [8*DW-1:0] prod_points;

  ipr_corr_cmul #(
      .DW     (DW),
      .RW     (RW),
      .SHIFT_W(SHIFT_W)
  ) u_cmul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (p3_valid_reg),
      .in_elements(p3_elements_reg),
      .in_shift   (p3_shift_reg),
      .in_root    (p3_root_reg),
      .out_valid  (prod_push),
      .out_points (prod_points)
  );

  // products waiting for the transform
  wire [8*DW-1:0] prod_head;
  wire            prod_valid;

  ipr_fifo #(
      .WIDTH(8 * DW),
      .DEPTH(PROD_DEPTH)
  ) u_products (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prod_push),
      .in_ready (product_ready),
      .in_data  (prod_points),
      .out_valid(prod_valid),
      .out_ready(prod_pop),
      .out_data (prod_head),
      .count    (product_count)
  );

  // transform jobs
  localparam JOB_W = EW + 4 + 9 + META_W;
  wire [META_W-1:0] job_meta = {
    rdq_out[D_TAG+:TW],
    rdq_out[D_FO+:3],
    rdq_out[D_ROOT+:6],
    rdq_out[D_SLOT+:5],
    rdq_out[D_FIRST_STREAM],
    rdq_out[D_LAST_STREAM],
    rdq_out[D_OCC_LAST]
  };
  wire [JOB_W-1:0] job_in = {
    rdq_out[D_EXP+:EW], rdq_out[D_LOG2M+:4], rdq_out[D_WORDS+:9] - 9'd1, job_meta
  };
  wire [JOB_W-1:0] job_head;
  wire job_valid;
  wire job_pop;

  ipr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(4)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_start),
      .in_ready (job_queue_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    (job_count)
  );

  // feeder
  reg               feed_active_reg;
  reg  [ JOB_W-1:0] feed_job_reg;
  reg  [       8:0] feed_beat_reg;
  wire [    EW-1:0] feed_exp = feed_job_reg[JOB_W-1-:EW];
  wire [       3:0] feed_log2m = feed_job_reg[JOB_W-EW-1-:4];
  wire [       8:0] feed_data_beats = feed_job_reg[META_W+:9];
  wire [META_W-1:0] feed_meta = feed_job_reg[META_W-1:0];
  wire [       8:0] feed_last_beat = (9'd1 << (feed_log2m - 4'd2)) - 9'd1;
  wire              feed_data_beat = (feed_beat_reg < feed_data_beats);
  wire              core_in_valid = feed_active_reg && (!feed_data_beat || prod_valid);
  wire              core_in_ready;
  wire              feed_take = core_in_valid && core_in_ready;
  wire              feed_end = feed_take && (feed_beat_reg == feed_last_beat);

  assign job_pop  = job_valid && (!feed_active_reg || feed_end);
  assign prod_pop = feed_take && feed_data_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      feed_active_reg <= 1'b0;
    end else begin
      if (job_pop) begin
        feed_active_reg <= 1'b1;
      end else if (feed_end) begin
        feed_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_pop) begin
      feed_job_reg  <= job_head;
      feed_beat_reg <= 9'd0;
    end else if (feed_take) begin
      feed_beat_reg <= feed_beat_reg + 9'd1;
    end
  end

  wire [META_W-1:0] core_out_meta;

  ipr_fft_core #(
      .DATA_W   (DW),
      .META_W   (META_W),
      .LOG2N_MIN(8),
      .LOG2N_MAX(11)
  ) u_ifft (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (core_in_valid),
      .in_ready  (core_in_ready),
      .in_data   (feed_data_beat ? prod_head : {8 * DW{1'b0}}),
      .in_first  (feed_beat_reg == 9'd0),
      .in_last   (feed_beat_reg == feed_last_beat),
      .in_log2n  (feed_log2m),
      .in_inverse(1'b1),
      .in_meta   (feed_meta),
      .in_exp    (feed_exp),
      .out_valid (ix_valid),
      .out_data  (ix_data),
      .out_index (ix_index),
      .out_first (ix_first),
      .out_last  (ix_last),
      .out_log2n (ix_log2n),
      .out_meta  (core_out_meta),
      .out_exp   (ix_exp)
  );

  assign ix_tag          = core_out_meta[17+:TW];
  assign ix_fo           = core_out_meta[14+:3];
  assign ix_root         = core_out_meta[8+:6];
  assign ix_slot         = core_out_meta[3+:5];
  assign ix_first_stream = core_out_meta[2];
  assign ix_last_stream  = core_out_meta[1];
  assign ix_pf_last      = core_out_meta[0];

endmodule
