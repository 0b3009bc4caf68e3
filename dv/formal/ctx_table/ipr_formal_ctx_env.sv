`include "ipr_defs.vh"

module ipr_formal_ctx_env (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr,
    input logic [ `IPR_TAG_W-1:0] wr_tag,
    input logic                   arm_fire,
    input logic [ `IPR_TAG_W-1:0] arm_tag,
    input logic                   bad_set,
    input logic [ `IPR_TAG_W-1:0] bad_tag,
    input logic                   cancel_valid,
    input logic [ `IPR_TAG_W-1:0] cancel_tag,
    input logic [            3:0] cancel_reason,
    input logic                   done_set,
    input logic [ `IPR_TAG_W-1:0] done_tag,
    input logic                   rel_valid,
    input logic [ `IPR_TAG_W-1:0] rel_tag,
    input logic [ `IPR_TAG_W-1:0] rd_tag,
    input logic [`IPR_CX_W-1:0]   wr_hdr,
    input logic [`IPR_SH_W-1:0]   shadow_act,
    input logic [ `IPR_TAG_W-1:0] follow_seed
);

  localparam int NC = `IPR_NCTX;
  localparam int TW = `IPR_TAG_W;

  logic              free_valid;
  logic [    TW-1:0] free_tag;
  logic              all_free;
  logic [    NC-1:0] st_done;
  logic [    NC-1:0] st_bad;
  logic [  NC*4-1:0] st_reason;
  logic [`IPR_HB_W-1:0] band_rd_hdr;
  logic [`IPR_HW_W-1:0] window_rd_hdr;
  logic [`IPR_HS_W-1:0] extract_rd_hdr;
  logic [`IPR_HC_W-1:0] corr_rd_hdr;
  logic [`IPR_HD_W-1:0] det_rd_hdr;
  logic [`IPR_AX_W-1:0] det_rd_ax;
  logic [`IPR_HX_W-1:0] cx_rd_hdr;
  logic [      15:0] rt_rd_data;
  logic [`IPR_PT_W-1:0] pt_rd_data;

  ipr_ctx_table dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_valid  (free_valid),
      .free_tag    (free_tag),
      .all_free    (all_free),
      .wr          (wr),
      .wr_tag      (wr_tag),
      .wr_hdr      (wr_hdr),
      .rt_we       (1'b0),
      .rt_addr     (10'd0),
      .rt_data     (16'd0),
      .rt_flush    (1'b0),
      .pt_we       (1'b0),
      .pt_addr     (10'd0),
      .pt_data     ({`IPR_PT_W{1'b0}}),
      .pt_flush    (1'b0),
      .arm_fire    (arm_fire),
      .arm_tag     (arm_tag),
      .shadow_act  (shadow_act),
      .bad_set     (bad_set),
      .bad_tag     (bad_tag),
      .cancel_valid(cancel_valid),
      .cancel_tag  (cancel_tag),
      .cancel_reason(cancel_reason),
      .done_set    (done_set),
      .done_tag    (done_tag),
      .rel_valid   (rel_valid),
      .rel_tag     (rel_tag),
      .band_rd_tag   (rd_tag),
      .band_rd_hdr   (band_rd_hdr),
      .window_rd_tag (rd_tag),
      .window_rd_hdr (window_rd_hdr),
      .extract_rd_tag(rd_tag),
      .extract_rd_hdr(extract_rd_hdr),
      .corr_rd_tag   (rd_tag),
      .corr_rd_hdr   (corr_rd_hdr),
      .det_rd_tag    (rd_tag),
      .det_rd_hdr    (det_rd_hdr),
      .det_rd_ax     (det_rd_ax),
      .cx_rd_tag     (rd_tag),
      .cx_rd_hdr     (cx_rd_hdr),
      .rt_rd_en    (1'b0),
      .rt_rd_addr  (10'd0),
      .rt_rd_data  (rt_rd_data),
      .pt_rd_en    (1'b0),
      .pt_rd_addr  (10'd0),
      .pt_rd_data  (pt_rd_data),
      .st_done     (st_done),
      .st_bad      (st_bad),
      .st_reason   (st_reason)
  );

  // reset first, then at any time
  logic started = 1'b0;
  logic live_reg = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    live_reg <= rst_n && started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // owners as admission and the pipeline see them
  logic [NC-1:0] owned_reg;
  logic [NC-1:0] done_reg;
  logic [NC-1:0] bad_reg;
  logic [NC-1:0] armed_reg;
  logic [3:0] reason_reg[NC];

  always @(*) begin
    if (rst_n) begin
      assume (!wr || !owned_reg[wr_tag]);
      assume (!rel_valid || owned_reg[rel_tag]);
      assume (!arm_fire || owned_reg[arm_tag]);
      assume (!bad_set || owned_reg[bad_tag]);
      assume (!cancel_valid || owned_reg[cancel_tag]);
      assume (!done_set || owned_reg[done_tag]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= '0;
      done_reg  <= '0;
      bad_reg   <= '0;
      armed_reg <= '0;
      for (int i = 0; i < NC; i++) reason_reg[i] <= `IPR_RR_NONE;
    end else begin
      if (done_set) done_reg[done_tag] <= 1'b1;
      // a stream mark counts only on an armed context
      if (arm_fire) armed_reg[arm_tag] <= 1'b1;
      if (bad_set && !bad_reg[bad_tag] && (armed_reg[bad_tag] || (arm_fire && arm_tag == bad_tag))) begin
        bad_reg[bad_tag] <= 1'b1;
        reason_reg[bad_tag] <= `IPR_RR_STREAM;
      end
      if (cancel_valid) begin
        done_reg[cancel_tag] <= 1'b1;
        if (!bad_reg[cancel_tag]) begin
          bad_reg[cancel_tag] <= 1'b1;
          reason_reg[cancel_tag] <= cancel_reason;
        end
      end
      if (rel_valid) begin
        armed_reg[rel_tag] <= 1'b0;
        owned_reg[rel_tag] <= 1'b0;
        done_reg[rel_tag] <= 1'b0;
        bad_reg[rel_tag] <= 1'b0;
        reason_reg[rel_tag] <= `IPR_RR_NONE;
      end
      if (wr) begin
        armed_reg[wr_tag] <= 1'b0;
        owned_reg[wr_tag] <= 1'b1;
        done_reg[wr_tag] <= 1'b0;
        bad_reg[wr_tag] <= 1'b0;
        reason_reg[wr_tag] <= `IPR_RR_NONE;
      end
    end
  end

  // header reads of one followed context, free and held from the first
  // cycle: a read returns the fields of the last allocation of its tag, an
  // allocation in the read cycle included
  logic [TW-1:0] follow_reg;
  wire [TW-1:0] follow = started ? follow_reg : follow_seed;
  logic hdr_known_reg = 1'b0;
  logic [`IPR_CX_W-1:0] hdr_reg;
  logic expect_valid_reg = 1'b0;
  logic [`IPR_CX_W-1:0] expect_reg;
  wire follow_wr = wr && wr_tag == follow;

  always @(posedge clk) begin
    if (!started) follow_reg <= follow_seed;
  end

  // the header registers have no reset, so neither has their reference
  always @(posedge clk) begin
    if (!started) begin
      hdr_known_reg <= 1'b0;
    end else if (follow_wr) begin
      hdr_known_reg <= 1'b1;
      hdr_reg <= wr_hdr;
    end
    expect_valid_reg <= started && rd_tag == follow && (hdr_known_reg || follow_wr);
    expect_reg <= follow_wr ? wr_hdr : hdr_reg;
  end

  wire [`IPR_CX_W-1:0] e = expect_reg;
  wire [`IPR_HB_W-1:0] band_expect = {
    e[`IPR_CX_SMASK], e[`IPR_CX_NREP], e[`IPR_CX_FFT_LOG2], e[`IPR_CX_DEC], e[`IPR_CX_NCO], e[`IPR_CX_ARM_T]
  };
  wire [`IPR_HW_W-1:0] window_expect = {e[`IPR_CX_SMASK], e[`IPR_CX_NREP], e[`IPR_CX_FFT_LOG2]};
  wire [`IPR_HS_W-1:0] extract_expect = {
    e[`IPR_CX_DOUBLE], e[`IPR_CX_HALF], e[`IPR_CX_SMASK], e[`IPR_CX_LCODE], e[`IPR_CX_FDM_LOG2], e[`IPR_CX_BIN7], e[`IPR_CX_BIN6], e[`IPR_CX_BIN5],
    e[`IPR_CX_BIN4], e[`IPR_CX_BIN3], e[`IPR_CX_BIN2], e[`IPR_CX_BIN1], e[`IPR_CX_BIN0]
  };
  wire [`IPR_HC_W-1:0] corr_expect = {
    e[`IPR_CX_K], e[`IPR_CX_SMASK], e[`IPR_CX_NROOT], e[`IPR_CX_LCODE], e[`IPR_CX_IFFT_LOG2], e[`IPR_CX_FFT_LOG2],
    e[`IPR_CX_FDM_LOG2], e[`IPR_CX_BIN7], e[`IPR_CX_BIN6], e[`IPR_CX_BIN5], e[`IPR_CX_BIN4], e[`IPR_CX_BIN3],
    e[`IPR_CX_BIN2], e[`IPR_CX_BIN1], e[`IPR_CX_BIN0]
  };
  wire [`IPR_HD_W-1:0] det_expect = {
    e[`IPR_CX_K], e[`IPR_CX_NROOT], e[`IPR_CX_NPRE], e[`IPR_CX_LCODE], e[`IPR_CX_FFT_LOG2], e[`IPR_CX_DEC]
  };

  wire [`IPR_HX_W-1:0] cx_expect = {
    e[`IPR_CX_FFT_LOG2], e[`IPR_CX_DOUBLE], e[`IPR_CX_HALF], e[`IPR_CX_K], e[`IPR_CX_SMASK], e[`IPR_CX_IFFT_LOG2],
    e[`IPR_CX_LCODE], e[`IPR_CX_FDM_LOG2], e[`IPR_CX_BINS]
  };

  logic [NC*4-1:0] reasons;

  always @(*) begin
    for (int i = 0; i < NC; i++) reasons[4*i+:4] = reason_reg[i];
  end

  wire [NC-1:0] below_offer = (NC'(1) << free_tag) - NC'(1);

  // the header registers keep their contents through a reset
  always @(posedge clk) begin
    if (started) begin
      hc_kept :
      assert (!hdr_known_reg || dut.kept_reg[follow] == {
        hdr_reg[`IPR_CX_DOUBLE],
        hdr_reg[`IPR_CX_HALF],
        hdr_reg[`IPR_CX_K],
        hdr_reg[`IPR_CX_BINS],
        hdr_reg[`IPR_CX_ARM_T],
        hdr_reg[`IPR_CX_NCO],
        hdr_reg[`IPR_CX_IFFT_LOG2],
        hdr_reg[`IPR_CX_FFT_LOG2],
        hdr_reg[`IPR_CX_DEC],
        hdr_reg[`IPR_CX_NPRE],
        hdr_reg[`IPR_CX_NROOT],
        hdr_reg[`IPR_CX_SMASK],
        hdr_reg[`IPR_CX_NREP],
        hdr_reg[`IPR_CX_FDM_LOG2],
        hdr_reg[`IPR_CX_LCODE]
      });
    end
  end

  // properties
  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      ctx_offer_free : assert (!free_valid || !owned_reg[free_tag]);
      ctx_offer_lowest : assert (free_valid == !(&owned_reg) && (~owned_reg & below_offer) == '0);
      ctx_busy_exact : assert (dut.busy_reg == owned_reg);
      ctx_armed_exact : assert (dut.armed_reg == armed_reg);
      ctx_all_free : assert (all_free == (owned_reg == '0));
      ctx_marks_owned : assert (((st_done | st_bad) & ~owned_reg) == '0);
      ctx_done_exact : assert (st_done == done_reg);
      ctx_bad_exact : assert (st_bad == bad_reg);
      ctx_reason_exact : assert (st_reason == reasons);
      ctx_header_read :
      assert (!expect_valid_reg || (band_rd_hdr == band_expect && window_rd_hdr == window_expect &&
                                    extract_rd_hdr == extract_expect && corr_rd_hdr == corr_expect &&
                                    det_rd_hdr == det_expect && cx_rd_hdr == cx_expect));
    end
  end

endmodule
