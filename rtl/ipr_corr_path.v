`include "ipr_defs.vh"

module ipr_corr_path #(
    parameter TW  = `IPR_TAG_W,
    parameter CXW = `IPR_CX_W
) (
    input wire clk,
    input wire rst_n,

    // forward transform output
    input wire                        fout_valid,
    input wire [8*`IPR_FFT_OUT_W-1:0] fout_data,
    input wire [    4*`IPR_BIN_W-1:0] fout_bin,
    input wire                        fout_first,
    input wire                        fout_last,
    input wire [              TW-1:0] fout_tag,
    input wire [   `IPR_STREAM_W-1:0] fout_stream,
    input wire [ `IPR_FFT_LOG2_W-1:0] fout_log2n,
    input wire [      `IPR_EXP_W-1:0] fout_exp,

    // context reads
    output wire [ TW-1:0] sc_rd_tag,
    input  wire [CXW-1:0] sc_rd_hdr,
    output wire [ TW-1:0] cr_rd_tag,
    input  wire [CXW-1:0] cr_rd_hdr,

    // canceller
    output wire                          cf_valid,
    output wire [                TW-1:0] cf_tag,
    input  wire                          cx_sh_valid,
    input  wire [                TW-1:0] cx_sh_tag,
    input  wire [         `IPR_FO_W-1:0] cx_sh_fo,
    input  wire [     `IPR_STREAM_W-1:0] cx_sh_stream,
    input  wire [      `IPR_SHIFT_W-1:0] cx_sh_value,
    input  wire                          cx_done_valid,
    input  wire [                TW-1:0] cx_done_tag,
    input  wire                          cx_rd_en,
    input  wire                          cx_rd_half,
    input  wire [     `IPR_STREAM_W-1:0] cx_rd_stream,
    input  wire [  `IPR_SPEC_ADDR_W-1:0] cx_rd_addr,
    output wire [4*2*`IPR_FFT_OUT_W-1:0] cx_rd_data,
    input  wire [                   3:0] cx_wr_en,
    input  wire                          cx_wr_half,
    input  wire [     `IPR_STREAM_W-1:0] cx_wr_stream,
    input  wire [4*`IPR_SPEC_ADDR_W-1:0] cx_wr_addr,
    input  wire [4*2*`IPR_FFT_OUT_W-1:0] cx_wr_data,

    // root sequences
    output wire                        rg_req_valid,
    input  wire                        rg_req_ready,
    output wire [              TW-1:0] rg_req_tag,
    output wire [`IPR_ROOT_SLOT_W-1:0] rg_req_root,
    output wire [    `IPR_LCODE_W-1:0] rg_req_lcode,
    input  wire                        rg_valid,
    output wire                        rg_ready,
    input  wire [   8*`IPR_ROOT_W-1:0] rg_data,
    input  wire                        rg_last,

    // profiles
    output wire                        pf_valid,
    input  wire                        pf_ready,
    output wire [              TW-1:0] pf_tag,
    output wire [       `IPR_FO_W-1:0] pf_fo,
    output wire [`IPR_ROOT_SLOT_W-1:0] pf_root,
    output wire [  `IPR_PB_ADDR_W-1:0] pf_base,
    output wire [ `IPR_FFT_LOG2_W-1:0] pf_log2n,
    output wire [      `IPR_EXP_W-1:0] pf_exp,
    output wire [ `IPR_PROF_SUM_W-1:0] pf_sum,
    output wire                        pf_last,
    output wire                        pf_pass,
    input  wire                        pf_done,
    input  wire                        pb_rd_en,
    input  wire [  `IPR_PB_ADDR_W-1:0] pb_rd_addr,
    output wire [   4*`IPR_PROF_W-1:0] pb_rd_data
);

  localparam DW = `IPR_FFT_OUT_W;
  localparam EW = `IPR_EXP_W;
  localparam PW = `IPR_PROF_W;
  localparam SADDR_W = `IPR_SPEC_ADDR_W;
  localparam SHIFT_W = `IPR_SHIFT_W;
  localparam PADDR_W = 11;

  // extraction to store
  wire [                 3:0] st_wr_en;
  wire [                 3:0] st_wr_half;
  wire [   `IPR_STREAM_W-1:0] st_wr_stream;
  wire [       4*SADDR_W-1:0] st_wr_addr;
  wire [          4*2*DW-1:0] st_wr_data;
  wire                        st_rd_en;
  wire                        st_rd_half;
  wire [   `IPR_STREAM_W-1:0] st_rd_stream;
  wire [         SADDR_W-1:0] st_rd_addr;
  wire [          4*2*DW-1:0] st_rd_data;
  wire                        cor_rd_en;
  wire                        cor_rd_half;
  wire [   `IPR_STREAM_W-1:0] cor_rd_stream;
  wire [         SADDR_W-1:0] cor_rd_addr;

  // extraction to correlator
  wire                        sx_valid;
  wire [              TW-1:0] sx_tag;
  wire [   `IPR_STREAM_W-1:0] sx_stream;
  wire                        sx_half;
  wire                        sx_double;
  wire                        sx_first;
  wire [       8*SHIFT_W-1:0] sx_shift;
  wire [              EW-1:0] sx_exp;
  wire                        rel_valid;
  wire                        rel_half;
  wire                        rel_double;

  // correlator to combiner
  wire                        ix_valid;
  wire [            8*DW-1:0] ix_data;
  wire [    4*`IPR_BIN_W-1:0] ix_index;
  wire                        ix_first;
  wire                        ix_last;
  wire [ `IPR_FFT_LOG2_W-1:0] ix_log2n;
  wire [              EW-1:0] ix_exp;
  wire [              TW-1:0] ix_tag;
  wire [       `IPR_FO_W-1:0] ix_fo;
  wire [`IPR_ROOT_SLOT_W-1:0] ix_root;
  wire [  `IPR_PB_SLOT_W-1:0] ix_slot;
  wire                        ix_first_stream;
  wire                        ix_last_stream;
  wire                        ix_pf_last;
  wire                        ix_pass;

  // profile storage
  wire                        acc_rd_en;
  wire [         PADDR_W-1:0] acc_rd_addr;
  wire [            4*PW-1:0] acc_rd_data;
  wire                        acc_wr_en;
  wire [         PADDR_W-1:0] acc_wr_addr;
  wire [            4*PW-1:0] acc_wr_data;
  wire                        fin_wr_en;
  wire [         PADDR_W-1:0] fin_wr_addr;
  wire [ `IPR_FFT_LOG2_W-1:0] fin_wr_log2n;
  wire [            4*PW-1:0] fin_wr_data;
  wire                        rsv_valid;
  wire [      `IPR_NPROF-1:0] rsv_mask;
  wire [      `IPR_NPROF-1:0] pb_busy;

  ipr_sc_extract #(
      .TW     (TW),
      .CXW    (CXW),
      .DW     (DW),
      .ADDR_W (SADDR_W),
      .SHIFT_W(SHIFT_W)
  ) u_sc_extract (
      .clk         (clk),
      .rst_n       (rst_n),
      .fout_valid  (fout_valid),
      .fout_data   (fout_data),
      .fout_bin    (fout_bin),
      .fout_first  (fout_first),
      .fout_last   (fout_last),
      .fout_tag    (fout_tag),
      .fout_stream (fout_stream),
      .fout_log2n  (fout_log2n),
      .fout_exp    (fout_exp),
      .sc_rd_tag   (sc_rd_tag),
      .sc_rd_hdr   (sc_rd_hdr),
      .st_wr_en    (st_wr_en),
      .st_wr_half  (st_wr_half),
      .st_wr_stream(st_wr_stream),
      .st_wr_addr  (st_wr_addr),
      .st_wr_data  (st_wr_data),
      .sx_valid    (sx_valid),
      .sx_tag      (sx_tag),
      .sx_stream   (sx_stream),
      .sx_half     (sx_half),
      .sx_double   (sx_double),
      .sx_first    (sx_first),
      .sx_shift    (sx_shift),
      .sx_exp      (sx_exp),
      .rel_valid   (rel_valid),
      .rel_half    (rel_half),
      .rel_double  (rel_double)
  );

  ipr_spec_store #(
      .DATA_W(2 * DW),
      .ADDR_W(SADDR_W)
  ) u_spec_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (st_wr_en),
      .wr_half     (st_wr_half),
      .wr_stream   (st_wr_stream),
      .wr_addr     (st_wr_addr),
      .wr_data     (st_wr_data),
      .cx_wr_en    (cx_wr_en),
      .cx_wr_half  (cx_wr_half),
      .cx_wr_stream(cx_wr_stream),
      .cx_wr_addr  (cx_wr_addr),
      .cx_wr_data  (cx_wr_data),
      .rd_en       (st_rd_en),
      .rd_half     (st_rd_half),
      .rd_stream   (st_rd_stream),
      .rd_addr     (st_rd_addr),
      .rd_data     (st_rd_data)
  );

  // The canceller reads the store only between the searches of an occasion,
  // when the correlator does not. A read of the correlator would win.
  assign st_rd_en     = cor_rd_en || cx_rd_en;
  assign st_rd_half   = cor_rd_en ? cor_rd_half : cx_rd_half;
  assign st_rd_stream = cor_rd_en ? cor_rd_stream : cx_rd_stream;
  assign st_rd_addr   = cor_rd_en ? cor_rd_addr : cx_rd_addr;
  assign cx_rd_data   = st_rd_data;

  ipr_correlator #(
      .TW     (TW),
      .CXW    (CXW),
      .DW     (DW),
      .ADDR_W (SADDR_W),
      .SHIFT_W(SHIFT_W)
  ) u_correlator (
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
      .rel_valid      (rel_valid),
      .rel_half       (rel_half),
      .rel_double     (rel_double),
      .cf_valid       (cf_valid),
      .cf_tag         (cf_tag),
      .cx_sh_valid    (cx_sh_valid),
      .cx_sh_tag      (cx_sh_tag),
      .cx_sh_fo       (cx_sh_fo),
      .cx_sh_stream   (cx_sh_stream),
      .cx_sh_value    (cx_sh_value),
      .cx_done_valid  (cx_done_valid),
      .cx_done_tag    (cx_done_tag),
      .cr_rd_tag      (cr_rd_tag),
      .cr_rd_hdr      (cr_rd_hdr),
      .st_rd_en       (cor_rd_en),
      .st_rd_half     (cor_rd_half),
      .st_rd_stream   (cor_rd_stream),
      .st_rd_addr     (cor_rd_addr),
      .st_rd_data     (st_rd_data),
      .rg_req_valid   (rg_req_valid),
      .rg_req_ready   (rg_req_ready),
      .rg_req_tag     (rg_req_tag),
      .rg_req_root    (rg_req_root),
      .rg_req_lcode   (rg_req_lcode),
      .rg_valid       (rg_valid),
      .rg_ready       (rg_ready),
      .rg_data        (rg_data),
      .rg_last        (rg_last),
      .pb_busy        (pb_busy),
      .rsv_valid      (rsv_valid),
      .rsv_mask       (rsv_mask),
      .ix_valid       (ix_valid),
      .ix_data        (ix_data),
      .ix_index       (ix_index),
      .ix_first       (ix_first),
      .ix_last        (ix_last),
      .ix_log2n       (ix_log2n),
      .ix_exp         (ix_exp),
      .ix_tag         (ix_tag),
      .ix_fo          (ix_fo),
      .ix_root        (ix_root),
      .ix_slot        (ix_slot),
      .ix_first_stream(ix_first_stream),
      .ix_last_stream (ix_last_stream),
      .ix_pf_last     (ix_pf_last),
      .ix_pass        (ix_pass)
  );

  ipr_combiner #(
      .TW(TW),
      .DW(DW),
      .PW(PW),
      .AW(PADDR_W)
  ) u_combiner (
      .clk            (clk),
      .rst_n          (rst_n),
      .ix_valid       (ix_valid),
      .ix_data        (ix_data),
      .ix_index       (ix_index),
      .ix_first       (ix_first),
      .ix_last        (ix_last),
      .ix_log2n       (ix_log2n),
      .ix_exp         (ix_exp),
      .ix_tag         (ix_tag),
      .ix_fo          (ix_fo),
      .ix_root        (ix_root),
      .ix_slot        (ix_slot),
      .ix_first_stream(ix_first_stream),
      .ix_last_stream (ix_last_stream),
      .ix_pf_last     (ix_pf_last),
      .ix_pass        (ix_pass),
      .acc_rd_en      (acc_rd_en),
      .acc_rd_addr    (acc_rd_addr),
      .acc_rd_data    (acc_rd_data),
      .acc_wr_en      (acc_wr_en),
      .acc_wr_addr    (acc_wr_addr),
      .acc_wr_data    (acc_wr_data),
      .fin_wr_en      (fin_wr_en),
      .fin_wr_addr    (fin_wr_addr),
      .fin_wr_log2n   (fin_wr_log2n),
      .fin_wr_data    (fin_wr_data),
      .pf_valid       (pf_valid),
      .pf_ready       (pf_ready),
      .pf_tag         (pf_tag),
      .pf_fo          (pf_fo),
      .pf_root        (pf_root),
      .pf_base        (pf_base),
      .pf_log2n       (pf_log2n),
      .pf_exp         (pf_exp),
      .pf_sum         (pf_sum),
      .pf_last        (pf_last),
      .pf_pass        (pf_pass)
  );

  ipr_prof_buf #(
      .PW(PW),
      .AW(PADDR_W)
  ) u_prof_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_data (acc_rd_data),
      .acc_wr_en   (acc_wr_en),
      .acc_wr_addr (acc_wr_addr),
      .acc_wr_data (acc_wr_data),
      .fin_wr_en   (fin_wr_en),
      .fin_wr_addr (fin_wr_addr),
      .fin_wr_log2n(fin_wr_log2n),
      .fin_wr_data (fin_wr_data),
      .pb_rd_en    (pb_rd_en),
      .pb_rd_addr  (pb_rd_addr),
      .pb_rd_data  (pb_rd_data),
      .rsv_valid   (rsv_valid),
      .rsv_mask    (rsv_mask),
      .pf_done     (pf_done),
      .pb_busy     (pb_busy)
  );

endmodule
