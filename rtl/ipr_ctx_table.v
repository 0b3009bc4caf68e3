`include "ipr_defs.vh"

module ipr_ctx_table (
    input  wire                               clk,
    input  wire                               rst_n,
    output wire                               free_valid,
    output wire [             `IPR_TAG_W-1:0] free_tag,
    output wire                               all_free,
    input  wire                               wr,
    input  wire [             `IPR_TAG_W-1:0] wr_tag,
    input  wire [              `IPR_CX_W-1:0] wr_hdr,
    input  wire                               rt_we,
    input  wire [         `IPR_RT_ADDR_W-1:0] rt_addr,
    input  wire [              `IPR_RT_W-1:0] rt_data,
    input  wire                               rt_flush,
    input  wire                               pt_we,
    input  wire [         `IPR_PT_ADDR_W-1:0] pt_addr,
    input  wire [              `IPR_PT_W-1:0] pt_data,
    input  wire                               pt_flush,
    input  wire                               arm_fire,
    input  wire [             `IPR_TAG_W-1:0] arm_tag,
    input  wire [              `IPR_SH_W-1:0] shadow_act,
    input  wire                               bad_set,
    input  wire [             `IPR_TAG_W-1:0] bad_tag,
    input  wire                               cancel_valid,
    input  wire [             `IPR_TAG_W-1:0] cancel_tag,
    input  wire [          `IPR_REASON_W-1:0] cancel_reason,
    input  wire                               done_set,
    input  wire [             `IPR_TAG_W-1:0] done_tag,
    input  wire                               rel_valid,
    input  wire [             `IPR_TAG_W-1:0] rel_tag,
    input  wire [             `IPR_TAG_W-1:0] band_rd_tag,
    output wire [              `IPR_HB_W-1:0] band_rd_hdr,
    input  wire [             `IPR_TAG_W-1:0] window_rd_tag,
    output wire [              `IPR_HW_W-1:0] window_rd_hdr,
    input  wire [             `IPR_TAG_W-1:0] extract_rd_tag,
    output wire [              `IPR_HS_W-1:0] extract_rd_hdr,
    input  wire [             `IPR_TAG_W-1:0] corr_rd_tag,
    output wire [              `IPR_HC_W-1:0] corr_rd_hdr,
    input  wire [             `IPR_TAG_W-1:0] det_rd_tag,
    output wire [              `IPR_HD_W-1:0] det_rd_hdr,
    output wire [              `IPR_AX_W-1:0] det_rd_ax,
    input  wire [             `IPR_TAG_W-1:0] cx_rd_tag,
    output wire [              `IPR_HX_W-1:0] cx_rd_hdr,
    input  wire                               rt_rd_en,
    input  wire [         `IPR_RT_ADDR_W-1:0] rt_rd_addr,
    output wire [              `IPR_RT_W-1:0] rt_rd_data,
    input  wire                               pt_rd_en,
    input  wire [         `IPR_PT_ADDR_W-1:0] pt_rd_addr,
    output wire [              `IPR_PT_W-1:0] pt_rd_data,
    output wire [              `IPR_NCTX-1:0] st_done,
    output wire [              `IPR_NCTX-1:0] st_bad,
    output wire [`IPR_NCTX*`IPR_REASON_W-1:0] st_reason
);

  localparam TW = `IPR_TAG_W;
  localparam NC = `IPR_NCTX;
  localparam AXW = `IPR_AX_W;

  integer i;

  // context state
  reg [NC-1:0] busy_reg;
  reg [NC-1:0] done_reg;
  reg [NC-1:0] bad_reg;
  reg [NC-1:0] armed_reg;
  reg [`IPR_REASON_W-1:0] reason_reg[0:NC-1];
  reg [AXW-1:0] ax_reg[0:NC-1];
  reg free_valid_reg;
  reg [TW-1:0] free_tag_reg;
  reg all_free_reg;

  reg [NC-1:0] busy_next;
  reg free_valid_next;
  reg [TW-1:0] free_tag_next;

  // a tag released in this cycle is offered from the next
  always @(*) begin
    busy_next = busy_reg;
    if (rel_valid) begin
      busy_next[rel_tag] = 1'b0;
    end
    if (wr) begin
      busy_next[wr_tag] = 1'b1;
    end
  end

  // lowest free tag
  always @(*) begin
    free_valid_next = 1'b0;
    free_tag_next   = {TW{1'b0}};
    for (i = NC - 1; i >= 0; i = i - 1) begin
      if (!busy_next[i]) begin
        free_valid_next = 1'b1;
        free_tag_next   = i[TW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {NC{1'b0}};
      done_reg <= {NC{1'b0}};
      bad_reg <= {NC{1'b0}};
      armed_reg <= {NC{1'b0}};
      free_valid_reg <= 1'b1;
      free_tag_reg <= {TW{1'b0}};
      all_free_reg <= 1'b1;
      for (i = 0; i < NC; i = i + 1) begin
        reason_reg[i] <= `IPR_RR_NONE;
      end
    end else begin
      busy_reg <= busy_next;
      free_valid_reg <= free_valid_next;
      free_tag_reg <= free_tag_next;
      all_free_reg <= ~|busy_next;

      // marks, a cancel's reason ahead of a stream mark of the same cycle
      for (i = 0; i < NC; i = i + 1) begin
        if (cancel_valid && cancel_tag == i[TW-1:0]) begin
          done_reg[i] <= 1'b1;
          bad_reg[i]  <= 1'b1;
          if (!bad_reg[i]) begin
            reason_reg[i] <= cancel_reason;
          end
        end else if (bad_set && bad_tag == i[TW-1:0] &&
                     (armed_reg[i] || (arm_fire && arm_tag == i[TW-1:0]))) begin
          bad_reg[i] <= 1'b1;
          if (!bad_reg[i]) begin
            reason_reg[i] <= `IPR_RR_STREAM;
          end
        end
        if (done_set && done_tag == i[TW-1:0]) begin
          done_reg[i] <= 1'b1;
        end

        // a stream mark counts only on an armed context, so a late mark
        // cannot reach a context that was freed and taken again
        if (arm_fire && arm_tag == i[TW-1:0]) begin
          armed_reg[i] <= 1'b1;
        end
        if ((wr && wr_tag == i[TW-1:0]) || (rel_valid && rel_tag == i[TW-1:0])) begin
          armed_reg[i] <= 1'b0;
          done_reg[i] <= 1'b0;
          bad_reg[i] <= 1'b0;
          reason_reg[i] <= `IPR_RR_NONE;
        end
      end
    end
  end

  assign free_valid = free_valid_reg;
  assign free_tag = free_tag_reg;
  assign all_free = all_free_reg;
  assign st_done = done_reg;
  assign st_bad = bad_reg;

  genvar k;
  generate
    for (k = 0; k < NC; k = k + 1) begin : g_reason
      assign st_reason[4*k+:4] = reason_reg[k];
    end
  endgenerate

  // arm-time copy of alpha, beta and gamma
  always @(posedge clk) begin
    if (arm_fire) begin
      ax_reg[arm_tag][`IPR_AX_ALPHA] <= shadow_act[`IPR_SH_ALPHA];
      ax_reg[arm_tag][`IPR_AX_BETA]  <= shadow_act[`IPR_SH_BETA];
      ax_reg[arm_tag][`IPR_AX_GAMMA] <= shadow_act[`IPR_SH_GAMMA];
    end
  end

  // header fields that some reader takes, one register array
  localparam K_LCODE = 0;
  localparam K_FDM_LOG2 = 2;
  localparam K_NREP = 4;
  localparam K_SMASK = 8;
  localparam K_NROOT = 16;
  localparam K_NPRE = 23;
  localparam K_DEC = 30;
  localparam K_FFT_LOG2 = 32;
  localparam K_IFFT_LOG2 = 36;
  localparam K_NCO = 40;
  localparam K_ARM_T = 72;
  localparam K_BINS = 104;
  localparam K_K = 208;
  localparam K_HALF = 211;
  localparam K_DOUBLE = 212;
  localparam KW = 213;

  reg [KW-1:0] kept_reg[0:NC-1];

  wire [KW-1:0] wr_kept = {
    wr_hdr[`IPR_CX_DOUBLE],
    wr_hdr[`IPR_CX_HALF],
    wr_hdr[`IPR_CX_K],
    wr_hdr[`IPR_CX_BINS],
    wr_hdr[`IPR_CX_ARM_T],
    wr_hdr[`IPR_CX_NCO],
    wr_hdr[`IPR_CX_IFFT_LOG2],
    wr_hdr[`IPR_CX_FFT_LOG2],
    wr_hdr[`IPR_CX_DEC],
    wr_hdr[`IPR_CX_NPRE],
    wr_hdr[`IPR_CX_NROOT],
    wr_hdr[`IPR_CX_SMASK],
    wr_hdr[`IPR_CX_NREP],
    wr_hdr[`IPR_CX_FDM_LOG2],
    wr_hdr[`IPR_CX_LCODE]
  };

  always @(posedge clk) begin
    if (wr) begin
      kept_reg[wr_tag] <= wr_kept;
    end
  end

  function [`IPR_HB_W-1:0] band_fields(input [KW-1:0] kept);
    band_fields = {
      kept[K_SMASK+:8],
      kept[K_NREP+:4],
      kept[K_FFT_LOG2+:4],
      kept[K_DEC+:2],
      kept[K_NCO+:32],
      kept[K_ARM_T+:32]
    };
  endfunction

  function [`IPR_HW_W-1:0] window_fields(input [KW-1:0] kept);
    window_fields = {kept[K_SMASK+:8], kept[K_NREP+:4], kept[K_FFT_LOG2+:4]};
  endfunction

  function [`IPR_HS_W-1:0] extract_fields(input [KW-1:0] kept);
    extract_fields = {
      kept[K_DOUBLE],
      kept[K_HALF],
      kept[K_SMASK+:8],
      kept[K_LCODE+:2],
      kept[K_FDM_LOG2+:2],
      kept[K_BINS+:104]
    };
  endfunction

  function [`IPR_HC_W-1:0] corr_fields(input [KW-1:0] kept);
    corr_fields = {
      kept[K_K+:3],
      kept[K_SMASK+:8],
      kept[K_NROOT+:7],
      kept[K_LCODE+:2],
      kept[K_IFFT_LOG2+:4],
      kept[K_FFT_LOG2+:4],
      kept[K_FDM_LOG2+:2],
      kept[K_BINS+:104]
    };
  endfunction

  function [`IPR_HD_W-1:0] det_fields(input [KW-1:0] kept);
    det_fields = {
      kept[K_K+:3],
      kept[K_NROOT+:7],
      kept[K_NPRE+:7],
      kept[K_LCODE+:2],
      kept[K_FFT_LOG2+:4],
      kept[K_DEC+:2]
    };
  endfunction

  function [`IPR_HX_W-1:0] cx_fields(input [KW-1:0] kept);
    cx_fields = {
      kept[K_FFT_LOG2+:4],
      kept[K_DOUBLE],
      kept[K_HALF],
      kept[K_K+:3],
      kept[K_SMASK+:8],
      kept[K_IFFT_LOG2+:4],
      kept[K_LCODE+:2],
      kept[K_FDM_LOG2+:2],
      kept[K_BINS+:104]
    };
  endfunction

  reg [`IPR_HB_W-1:0] band_hdr_reg;
  reg [`IPR_HW_W-1:0] window_hdr_reg;
  reg [`IPR_HS_W-1:0] extract_hdr_reg;
  reg [`IPR_HC_W-1:0] corr_hdr_reg;
  reg [`IPR_HD_W-1:0] det_hdr_reg;
  reg [AXW-1:0] det_ax_reg;
  reg [`IPR_HX_W-1:0] cx_hdr_reg;

  // A read of the context written in the same clock returns the new header,
  // so a reader never sees the occasion that held the tag before.
  always @(posedge clk) begin
    band_hdr_reg <= band_fields((wr && wr_tag == band_rd_tag) ? wr_kept : kept_reg[band_rd_tag]);
    window_hdr_reg <= window_fields(
        (wr && wr_tag == window_rd_tag) ? wr_kept : kept_reg[window_rd_tag]
    );
    extract_hdr_reg <= extract_fields(
        (wr && wr_tag == extract_rd_tag) ? wr_kept : kept_reg[extract_rd_tag]
    );
    corr_hdr_reg <= corr_fields((wr && wr_tag == corr_rd_tag) ? wr_kept : kept_reg[corr_rd_tag]);
    det_hdr_reg <= det_fields((wr && wr_tag == det_rd_tag) ? wr_kept : kept_reg[det_rd_tag]);
    det_ax_reg <= ax_reg[det_rd_tag];
    cx_hdr_reg <= cx_fields((wr && wr_tag == cx_rd_tag) ? wr_kept : kept_reg[cx_rd_tag]);
  end

  assign band_rd_hdr = band_hdr_reg;
  assign window_rd_hdr = window_hdr_reg;
  assign extract_rd_hdr = extract_hdr_reg;
  assign corr_rd_hdr = corr_hdr_reg;
  assign det_rd_hdr = det_hdr_reg;
  assign det_rd_ax = det_ax_reg;
  assign cx_rd_hdr = cx_hdr_reg;

  // root and preamble tables, address {tag, slot}
  // Root generation reads one entry at most every second clock, so the root
  // table takes the short latency. The preparation walk reads one entry a
  // clock from any slot, so the preamble table needs three clocks.
  ipr_ram_pair #(
      .DEPTH   (NC * 64),
      .WIDTH   (16),
      .READ_LAT(2),
      .SHAPE   ("256x32")
  ) u_root (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (rt_we),
      .wr_addr (rt_addr),
      .wr_data (rt_data),
      .wr_flush(rt_flush),
      .rd_en   (rt_rd_en),
      .rd_addr (rt_rd_addr),
      .rd_data (rt_rd_data)
  );

  ipr_ram_pair #(
      .DEPTH   (NC * 64),
      .WIDTH   (`IPR_PT_W),
      .READ_LAT(3),
      .SHAPE   ("256x128")
  ) u_pre (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (pt_we),
      .wr_addr (pt_addr),
      .wr_data (pt_data),
      .wr_flush(pt_flush),
      .rd_en   (pt_rd_en),
      .rd_addr (pt_rd_addr),
      .rd_data (pt_rd_data)
  );

  // only alpha, beta and gamma are taken at the arm point, and no reader takes the
  // rest of the header
  wire unused_ok = &{
    1'b0,
    shadow_act[`IPR_SH_W-1:`IPR_AX_W],
    wr_hdr[`IPR_CX_SCS],
    wr_hdr[`IPR_CX_WIDE],
    wr_hdr[`IPR_CX_LONG],
    wr_hdr[`IPR_CX_SFN],
    wr_hdr[`IPR_CX_SUBFRAME],
    wr_hdr[`IPR_CX_NSLOT],
    wr_hdr[`IPR_CX_LSYM],
    wr_hdr[`IPR_CX_NT],
    wr_hdr[`IPR_CX_COOKIE],
    wr_hdr[`IPR_CX_DINDEX],
    wr_hdr[`IPR_CX_SEQ_T],
    wr_hdr[`IPR_CX_LAST_T],
    wr_hdr[`IPR_CX_BOUND],
    wr_hdr[`IPR_CX_KEPT]
  };

endmodule
