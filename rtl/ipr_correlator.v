`include "ipr_defs.vh"

module ipr_correlator #(
    parameter TW      = `IPR_TAG_W,
    parameter CXW     = `IPR_CX_W,
    parameter DW      = `IPR_FFT_OUT_W,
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

    // spectrum half released
    output reg rel_valid,
    output reg rel_half,
    output reg rel_double,

    // cancellation between the searches
    output wire                     cf_valid,
    output wire [           TW-1:0] cf_tag,
    input  wire                     cx_sh_valid,
    input  wire [           TW-1:0] cx_sh_tag,
    input  wire [    `IPR_FO_W-1:0] cx_sh_fo,
    input  wire [`IPR_STREAM_W-1:0] cx_sh_stream,
    input  wire [      SHIFT_W-1:0] cx_sh_value,
    input  wire                     cx_done_valid,
    input  wire [           TW-1:0] cx_done_tag,

    // context read
    output wire [ TW-1:0] cr_rd_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // the header carries every field of the occasion, few of them are read here
    input  wire [CXW-1:0] cr_rd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // spectrum store reads, five-cycle latency
    output reg                      st_rd_en,
    output reg                      st_rd_half,
    output reg  [`IPR_STREAM_W-1:0] st_rd_stream,
    output reg  [       ADDR_W-1:0] st_rd_addr,
    input  wire [       4*2*DW-1:0] st_rd_data,

    // root sequences
    output wire                        rg_req_valid,
    input  wire                        rg_req_ready,
    output wire [              TW-1:0] rg_req_tag,
    output wire [`IPR_ROOT_SLOT_W-1:0] rg_req_root,
    output wire [    `IPR_LCODE_W-1:0] rg_req_lcode,
    input  wire                        rg_valid,
    output wire                        rg_ready,
    input  wire [   8*`IPR_ROOT_W-1:0] rg_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats are counted from the length code, and the checker compares rg_last
    input  wire                        rg_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // final profile storage
    input  wire [`IPR_NPROF-1:0] pb_busy,
    output reg                   rsv_valid,
    output reg  [`IPR_NPROF-1:0] rsv_mask,

    // inverse transform output
    output wire                        ix_valid,
    output wire [            8*DW-1:0] ix_data,
    output wire [    4*`IPR_BIN_W-1:0] ix_index,
    output wire                        ix_first,
    output wire                        ix_last,
    output wire [ `IPR_FFT_LOG2_W-1:0] ix_log2n,
    output wire [      `IPR_EXP_W-1:0] ix_exp,
    output wire [              TW-1:0] ix_tag,
    output wire [       `IPR_FO_W-1:0] ix_fo,
    output wire [`IPR_ROOT_SLOT_W-1:0] ix_root,
    output wire [  `IPR_PB_SLOT_W-1:0] ix_slot,
    output wire                        ix_first_stream,
    output wire                        ix_last_stream,
    output wire                        ix_pf_last,
    output wire                        ix_pass
);

  localparam EW = `IPR_EXP_W;
  localparam BW = `IPR_BIN_W;
  localparam META_W = 1 + TW + 3 + 6 + 5 + 3;

  // issued profiles
  wire                        pr_valid;
  wire                        pr_ready;
  wire [              TW-1:0] pr_tag;
  wire                        pr_occ_last;
  wire                        pr_search_end;
  wire                        pr_pass;
  wire                        pr_double;
  wire                        pr_half;
  wire [          ADDR_W-1:0] pr_base;
  wire [              BW-1:0] pr_bin;
  wire [                 1:0] pr_offset;
  wire [         SHIFT_W-1:0] pr_shift;
  wire [              EW-1:0] pr_exp;
  wire                        pr_last_stream;
  wire                        pr_first_stream;
  wire [   `IPR_STREAM_W-1:0] pr_stream;
  wire [  `IPR_PB_SLOT_W-1:0] pr_slot;
  wire [`IPR_ROOT_SLOT_W-1:0] pr_root;
  wire [       `IPR_FO_W-1:0] pr_fo;
  wire [  `IPR_SEQ_LEN_W-1:0] pr_seq_len;
  wire [`IPR_OCC_WORDS_W-1:0] pr_words;
  wire [ `IPR_FFT_LOG2_W-1:0] pr_log2m;
  wire [ `IPR_FFT_LOG2_W-1:0] pr_log2n;

  ipr_corr_seq #(
      .TW     (TW),
      .CXW    (CXW),
      .ADDR_W (ADDR_W),
      .SHIFT_W(SHIFT_W)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .sx_valid       (sx_valid),
      .sx_tag         (sx_tag),
      .sx_stream      (sx_stream),
      .sx_half        (sx_half),
      .sx_double      (sx_double),
      .sx_first       (sx_first),
      .sx_shift       (sx_shift),
      .sx_exp         (sx_exp),
      .cx_sh_valid    (cx_sh_valid),
      .cx_sh_tag      (cx_sh_tag),
      .cx_sh_fo       (cx_sh_fo),
      .cx_sh_stream   (cx_sh_stream),
      .cx_sh_value    (cx_sh_value),
      .cx_done_valid  (cx_done_valid),
      .cx_done_tag    (cx_done_tag),
      .cr_rd_tag      (cr_rd_tag),
      .cr_rd_hdr      (cr_rd_hdr),
      .rg_req_valid   (rg_req_valid),
      .rg_req_ready   (rg_req_ready),
      .rg_req_tag     (rg_req_tag),
      .rg_req_root    (rg_req_root),
      .rg_req_lcode   (rg_req_lcode),
      .pb_busy        (pb_busy),
      .rsv_valid      (rsv_valid),
      .rsv_mask       (rsv_mask),
      .pr_valid       (pr_valid),
      .pr_ready       (pr_ready),
      .pr_tag         (pr_tag),
      .pr_occ_last    (pr_occ_last),
      .pr_search_end  (pr_search_end),
      .pr_pass        (pr_pass),
      .pr_double      (pr_double),
      .pr_half        (pr_half),
      .pr_base        (pr_base),
      .pr_bin         (pr_bin),
      .pr_offset      (pr_offset),
      .pr_shift       (pr_shift),
      .pr_exp         (pr_exp),
      .pr_last_stream (pr_last_stream),
      .pr_first_stream(pr_first_stream),
      .pr_stream      (pr_stream),
      .pr_slot        (pr_slot),
      .pr_root        (pr_root),
      .pr_fo          (pr_fo),
      .pr_seq_len     (pr_seq_len),
      .pr_words       (pr_words),
      .pr_log2m       (pr_log2m),
      .pr_log2n       (pr_log2n)
  );

  // store reads and products
  wire            job_queue_ready;
  wire            prod_valid;
  wire            prod_pop;
  wire [8*DW-1:0] prod_head;

  ipr_corr_read #(
      .TW     (TW),
      .DW     (DW),
      .ADDR_W (ADDR_W),
      .SHIFT_W(SHIFT_W)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .pr_valid     (pr_valid),
      .pr_ready     (pr_ready),
      .pr_tag       (pr_tag),
      .pr_occ_last  (pr_occ_last),
      .pr_search_end(pr_search_end),
      .pr_double    (pr_double),
      .pr_half      (pr_half),
      .pr_base      (pr_base),
      .pr_bin       (pr_bin),
      .pr_offset    (pr_offset),
      .pr_shift     (pr_shift),
      .pr_stream    (pr_stream),
      .pr_seq_len   (pr_seq_len),
      .pr_words     (pr_words),
      .pr_log2n     (pr_log2n),
      .job_ready    (job_queue_ready),
      .rel_valid    (rel_valid),
      .rel_half     (rel_half),
      .rel_double   (rel_double),
      .cf_valid     (cf_valid),
      .cf_tag       (cf_tag),
      .st_rd_en     (st_rd_en),
      .st_rd_half   (st_rd_half),
      .st_rd_stream (st_rd_stream),
      .st_rd_addr   (st_rd_addr),
      .st_rd_data   (st_rd_data),
      .rg_valid     (rg_valid),
      .rg_ready     (rg_ready),
      .rg_data      (rg_data),
      .prod_valid   (prod_valid),
      .prod_pop     (prod_pop),
      .prod_head    (prod_head)
  );

  // transform jobs
  localparam JOB_W = EW + 4 + 9 + META_W;
  wire [META_W-1:0] job_meta = {
    pr_pass,
    pr_tag,
    pr_fo,
    pr_root,
    pr_slot,
    pr_first_stream,
    pr_last_stream,
    pr_occ_last || pr_search_end
  };
  wire [JOB_W-1:0] job_in = {pr_exp, pr_log2m, pr_words - 9'd1, job_meta};
  wire [JOB_W-1:0] job_head;
  wire job_valid;
  wire job_pop;

  // the job level is implied by the read engine, which waits for job_queue_ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ipr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(4)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pr_valid && pr_ready),
      .in_ready (job_queue_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    (job_count)
  );


  // feeder
  reg                        feed_active_reg;
  reg  [          JOB_W-1:0] feed_job_reg;
  reg  [                8:0] feed_beat_reg;
  wire [             EW-1:0] feed_exp = feed_job_reg[JOB_W-1-:EW];
  wire [`IPR_FFT_LOG2_W-1:0] feed_log2m = feed_job_reg[JOB_W-EW-1-:4];
  wire [                8:0] feed_data_beats = feed_job_reg[META_W+:9];
  wire [         META_W-1:0] feed_meta = feed_job_reg[META_W-1:0];
  wire [                8:0] feed_last_beat = (9'd1 << (feed_log2m - 4'd2)) - 9'd1;
  wire                       feed_data_beat = (feed_beat_reg < feed_data_beats);
  wire                       core_in_valid = feed_active_reg && (!feed_data_beat || prod_valid);
  wire                       core_in_ready;
  wire                       feed_take = core_in_valid && core_in_ready;
  wire                       feed_end = feed_take && (feed_beat_reg == feed_last_beat);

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

  assign ix_pass         = core_out_meta[17+TW];
  assign ix_tag          = core_out_meta[17+:TW];
  assign ix_fo           = core_out_meta[14+:3];
  assign ix_root         = core_out_meta[8+:6];
  assign ix_slot         = core_out_meta[3+:5];
  assign ix_first_stream = core_out_meta[2];
  assign ix_last_stream  = core_out_meta[1];
  assign ix_pf_last      = core_out_meta[0];

endmodule
