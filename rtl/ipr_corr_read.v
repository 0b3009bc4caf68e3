`include "ipr_defs.vh"

module ipr_corr_read #(
    parameter TW      = `IPR_TAG_W,
    parameter DW      = `IPR_FFT_OUT_W,
    parameter ADDR_W  = `IPR_SPEC_ADDR_W,
    parameter SHIFT_W = `IPR_SHIFT_W
) (
    input wire clk,
    input wire rst_n,

    // issued profiles
    input  wire                        pr_valid,
    output wire                        pr_ready,
    input  wire [              TW-1:0] pr_tag,
    input  wire                        pr_occ_last,
    input  wire                        pr_search_end,
    input  wire                        pr_double,
    input  wire                        pr_half,
    input  wire [          ADDR_W-1:0] pr_base,
    input  wire [      `IPR_BIN_W-1:0] pr_bin,
    input  wire [                 1:0] pr_offset,
    input  wire [         SHIFT_W-1:0] pr_shift,
    input  wire [   `IPR_STREAM_W-1:0] pr_stream,
    input  wire [  `IPR_SEQ_LEN_W-1:0] pr_seq_len,
    input  wire [`IPR_OCC_WORDS_W-1:0] pr_words,
    input  wire [ `IPR_FFT_LOG2_W-1:0] pr_log2n,

    // room for the profile's transform job
    input wire job_ready,

    // spectrum half released
    output reg rel_valid,
    output reg rel_half,
    output reg rel_double,

    // first search read out
    output reg          cf_valid,
    output reg [TW-1:0] cf_tag,

    // spectrum store reads, five-cycle latency
    output reg                      st_rd_en,
    output reg                      st_rd_half,
    output reg  [`IPR_STREAM_W-1:0] st_rd_stream,
    output reg  [       ADDR_W-1:0] st_rd_addr,
    input  wire [       4*2*DW-1:0] st_rd_data,

    // root beats
    input  wire                     rg_valid,
    output wire                     rg_ready,
    input  wire [8*`IPR_ROOT_W-1:0] rg_data,

    // products
    output wire            prod_valid,
    input  wire            prod_pop,
    output wire [8*DW-1:0] prod_head
);

  localparam BW = `IPR_BIN_W;
  localparam RW = `IPR_ROOT_W;
  localparam PROD_DEPTH = 16;
  localparam RG_DEPTH = 8;

  // queue levels that the credit rule makes redundant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     3:0] root_beat_count;
  wire [     4:0] product_count;
  wire            product_ready;
  /* verilator lint_on UNUSEDSIGNAL */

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
  reg rd_active_reg;
  reg [8:0] rd_group_reg;
  reg [BW-1:0] rd_bin_reg;
  reg [4:0] credit_reg;
  reg [`IPR_FFT_LOG2_W-1:0] rd_log2n_reg;
  reg [`IPR_OCC_WORDS_W-1:0] rd_words_reg;
  reg [ADDR_W-1:0] rd_base_reg;
  reg rd_half_reg;
  reg rd_double_reg;
  reg rd_occ_last_reg;
  reg rd_search_end_reg;
  reg [TW-1:0] rd_tag_reg;
  reg [`IPR_STREAM_W-1:0] rd_stream_reg;
  reg [`IPR_SEQ_LEN_W-1:0] rd_seq_len_reg;
  reg [SHIFT_W-1:0] rd_shift_reg;
  reg [1:0] rd_offset_reg;

  wire [BW-1:0] rd_mask = ({{(BW - 1) {1'b0}}, 1'b1} << rd_log2n_reg) - 1'b1;
  wire rd_producing = (rd_group_reg != 9'd0);
  wire rd_credit_ok = (credit_reg != PROD_DEPTH[4:0]);
  wire rd_go = rd_active_reg && (!rd_producing || (rg_head_valid && rd_credit_ok));
  wire rd_done = rd_go && (rd_group_reg == rd_words_reg - 9'd1);
  wire rd_start = pr_valid && job_ready && (!rd_active_reg || rd_done);

  assign pr_ready = rd_start;
  assign rg_pop   = rd_go && rd_producing;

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
      rd_log2n_reg      <= pr_log2n;
      rd_words_reg      <= pr_words;
      rd_base_reg       <= pr_base;
      rd_half_reg       <= pr_half;
      rd_double_reg     <= pr_double;
      rd_occ_last_reg   <= pr_occ_last;
      rd_search_end_reg <= pr_search_end;
      rd_tag_reg        <= pr_tag;
      rd_stream_reg     <= pr_stream;
      rd_seq_len_reg    <= pr_seq_len;
      rd_shift_reg      <= pr_shift;
      rd_offset_reg     <= pr_offset;
      rd_group_reg      <= 9'd0;
      rd_bin_reg        <= pr_bin;
    end else if (rd_go) begin
      rd_group_reg <= rd_group_reg + 9'd1;
      rd_bin_reg   <= (rd_bin_reg + {{(BW - 3) {1'b0}}, 3'd4}) & rd_mask;
    end
  end


  // read pipeline, data returns ST_LAT + 1 clocks after rd_go
  localparam ST_LAT = 5;
  localparam A_QUARTER = 0;
  localparam A_OFFSET = A_QUARTER + 2;
  localparam A_SHIFT = A_OFFSET + 2;
  localparam A_INDEX = A_SHIFT + SHIFT_W;
  localparam A_SEQ_LEN = A_INDEX + 11;
  localparam A_HALF = A_SEQ_LEN + 11;
  localparam A_DOUBLE = A_HALF + 1;
  localparam A_TAG = A_DOUBLE + 1;
  localparam A_ROOT = A_TAG + TW;
  localparam A_W = A_ROOT + 8 * RW;

  reg [ST_LAT:0] a_valid_reg;
  reg [ST_LAT:0] a_produce_reg;
  reg [ST_LAT:0] a_release_reg;
  reg [ST_LAT:0] a_search_end_reg;
  reg [(ST_LAT+1)*A_W-1:0] a_reg;


  reg [1:0] rd_quarter;
  always @(*) begin
    case (rd_log2n_reg)
      4'd11:   rd_quarter = rd_bin_reg[10:9];
      4'd12:   rd_quarter = rd_bin_reg[11:10];
      default: rd_quarter = rd_bin_reg[12:11];
    endcase
  end

  wire [A_W-1:0] a0 = {
    rg_head,
    rd_tag_reg,
    rd_double_reg,
    rd_half_reg,
    rd_seq_len_reg,
    rd_group_reg - 9'd1,
    2'b00,
    rd_shift_reg,
    rd_offset_reg,
    rd_quarter
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rd_en         <= 1'b0;
      a_valid_reg      <= {(ST_LAT + 1) {1'b0}};
      a_produce_reg    <= {(ST_LAT + 1) {1'b0}};
      a_release_reg    <= {(ST_LAT + 1) {1'b0}};
      a_search_end_reg <= {(ST_LAT + 1) {1'b0}};
    end else begin
      st_rd_en         <= rd_go;
      a_valid_reg      <= {a_valid_reg[ST_LAT-1:0], rd_go};
      a_produce_reg    <= {a_produce_reg[ST_LAT-1:0], rd_go && rd_producing};
      a_release_reg    <= {a_release_reg[ST_LAT-1:0], rd_done && rd_occ_last_reg};
      a_search_end_reg <= {a_search_end_reg[ST_LAT-1:0], rd_done && rd_search_end_reg};
    end
  end

  always @(posedge clk) begin
    st_rd_half   <= rd_half_reg;
    st_rd_stream <= rd_stream_reg;
    st_rd_addr   <= rd_base_reg + {{(ADDR_W - 9) {1'b0}}, rd_group_reg};
    a_reg        <= {a_reg[ST_LAT*A_W-1:0], a0};
  end

  // stage that meets the read data
  wire           ar_valid = a_valid_reg[ST_LAT];
  wire           ar_produce = a_produce_reg[ST_LAT];
  wire           ar_release = a_release_reg[ST_LAT];
  wire           ar_search_end = a_search_end_reg[ST_LAT];
  wire [A_W-1:0] ar_word = a_reg[ST_LAT*A_W+:A_W];

  // the half is free once its last read has left the banks
  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
    end else begin
      rel_valid <= ar_release;
    end
  end

  always @(posedge clk) begin
    rel_half   <= ar_word[A_HALF];
    rel_double <= ar_word[A_DOUBLE];
  end

  // the same point ends the first search of an occasion with cancellation
  always @(posedge clk) begin
    if (!rst_n) begin
      cf_valid <= 1'b0;
    end else begin
      cf_valid <= ar_search_end;
    end
  end

  always @(posedge clk) begin
    cf_tag <= ar_word[A_TAG+:TW];
  end

  // undo the sub-bank rotation, then realign to element groups
  wire    [               1:0] ar_quarter = ar_word[A_QUARTER+:2];
  wire    [               1:0] ar_offset = ar_word[A_OFFSET+:2];
  wire    [              10:0] ar_index = ar_word[A_INDEX+:11];
  wire    [`IPR_SEQ_LEN_W-1:0] ar_seq_len = ar_word[A_SEQ_LEN+:11];
  reg     [        4*2*DW-1:0] group_data;
  reg     [        4*2*DW-1:0] prev_data_reg;
  reg     [        4*2*DW-1:0] elements;
  reg     [               2:0] pos;
  reg     [               1:0] bank;
  integer                      j;
  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      bank = j[1:0] + ar_quarter;
      group_data[j*2*DW+:2*DW] = st_rd_data[bank*2*DW+:2*DW];
    end
    for (j = 0; j < 4; j = j + 1) begin
      pos = {1'b0, ar_offset} + j[2:0];
      if ((ar_index + j[10:0]) >= ar_seq_len) begin
        elements[j*2*DW+:2*DW] = {2 * DW{1'b0}};
      end else if (pos[2]) begin
        elements[j*2*DW+:2*DW] = group_data[pos[1:0]*2*DW+:2*DW];
      end else begin
        elements[j*2*DW+:2*DW] = prev_data_reg[pos[1:0]*2*DW+:2*DW];
      end
    end
  end

  always @(posedge clk) begin
    if (ar_valid) begin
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
      p3_valid_reg <= ar_produce;
    end
  end

  always @(posedge clk) begin
    p3_elements_reg <= elements;
    p3_shift_reg    <= ar_word[A_SHIFT+:SHIFT_W];
    p3_root_reg     <= ar_word[A_ROOT+:8*RW];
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

endmodule
