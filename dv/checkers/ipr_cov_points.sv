`include "ipr_defs.vh"

module ipr_cov_points (
    input wire clk,
    input wire rst_n,

    input wire [  `IPR_AXIL_AW-1:0] s_axil_awaddr,
    input wire                      s_axil_awvalid,
    input wire                      s_axil_awready,
    input wire [  `IPR_AXIL_DW-1:0] s_axil_wdata,
    input wire [`IPR_AXIL_DW/8-1:0] s_axil_wstrb,
    input wire                      s_axil_wvalid,
    input wire                      s_axil_wready,
    input wire                      s_axil_bvalid,
    input wire                      s_axil_bready,
    input wire [  `IPR_AXIL_AW-1:0] s_axil_araddr,
    input wire                      s_axil_arvalid,
    input wire                      s_axil_arready,
    input wire [  `IPR_AXIL_DW-1:0] s_axil_rdata,
    input wire [               1:0] s_axil_rresp,
    input wire                      s_axil_rvalid,
    input wire                      s_axil_rready,

    input wire [`IPR_AXI_DW-1:0] m_axi_wdata,
    input wire                   m_axi_wlast,
    input wire                   m_axi_wvalid,
    input wire                   m_axi_wready,
    input wire [            1:0] m_axi_bresp,
    input wire                   m_axi_bvalid,
    input wire                   m_axi_bready,
    input wire [            1:0] m_axi_rresp,
    input wire                   m_axi_rvalid,
    input wire                   m_axi_rready,

    input wire [`IPR_NSTREAM-1:0] s_axis_rx_tuser,
    input wire [`IPR_NSTREAM-1:0] s_axis_rx_tvalid,
    input wire [`IPR_NSTREAM-1:0] s_axis_rx_tready,
    input wire                    slot_strobe,
    input wire [             9:0] slot_sfn,
    input wire [             4:0] slot_num,

    input wire                 tok_valid,
    input wire                 tok_ready,
    input wire [`IPR_TK_W-1:0] tok_data,
    input wire                 adm_ctx_wr,
    input wire [`IPR_CX_W-1:0] adm_ctx_hdr,
    input wire                 adm_pt_we,
    input wire [          9:0] adm_pt_addr,
    input wire [`IPR_PT_W-1:0] adm_pt_data,

    input wire       ing_valid,
    input wire [1:0] ing_bad,

    input wire                     dr_valid,
    input wire [`IPR_TAG_W-1:0]    dr_tag,
    input wire [2:0]               dr_fo,
    input wire [5:0]               dr_pre,
    input wire                     dr_detect,
    input wire                     dr_fo_valid
);

  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam int CTRL_SOFT_RESET = 1;
  localparam int CTRL_COMMIT = 2;
  localparam int STATUS_RPT_WAIT = 4;
  localparam int STATUS_COMMIT_HELD = 5;
  localparam logic [4:0] LAST_SLOT = 5'(`IPR_SLOTS_PER_FRAME - 1);
  localparam int SLOT_SAMPLES = `IPR_SLOT_SAMPLES;

  // the elastic buffer leaves its aligned level by more than 12 samples
  localparam int STREAM_DRIFT = 12;

  // register writes and reads
  logic [11:0] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic [11:0] rd_addr;
  logic        wr_done;
  logic        rd_done;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) wr_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      wr_data <= s_axil_wdata;
      wr_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) rd_addr <= s_axil_araddr;
  end

  assign wr_done = s_axil_bvalid && s_axil_bready;
  assign rd_done = s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b00;

  wire ctrl_write = wr_done && wr_addr == REG_CTRL && wr_strb[0];
  wire soft_reset_write = ctrl_write && wr_data[CTRL_SOFT_RESET];
  wire commit_write = ctrl_write && wr_data[CTRL_COMMIT];
  wire status_read = rd_done && rd_addr == REG_STATUS;

  // records owed to software
  wire token_push = tok_valid && tok_ready;
  wire token_accept = tok_data[`IPR_TK_ACCEPT];
  wire [3:0] token_reason = tok_data[`IPR_TK_REASON];
  wire record_done = m_axi_bvalid && m_axi_bready;
  int owed;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset_write) begin
      owed <= 0;
    end else begin
      owed <= owed + (token_push ? (1 << tok_data[`IPR_TK_FDM_LOG2]) : 0)
          - ((record_done && owed > 0) ? 1 : 0);
    end
  end

  wire busy = owed > 0;

  // record headers on the write channel
  logic w_first;
  always_ff @(posedge clk) begin
    if (!rst_n) w_first <= 1'b1;
    else if (m_axi_wvalid && m_axi_wready) w_first <= m_axi_wlast;
  end

  wire record_head = m_axi_wvalid && m_axi_wready && w_first;
  wire [3:0] record_reason = m_axi_wdata[7:4];

  // admitted occasions
  wire [1:0] adm_scs = adm_ctx_hdr[`IPR_CX_SCS];
  wire [1:0] adm_lcode = adm_ctx_hdr[`IPR_CX_LCODE];
  wire adm_wide = adm_ctx_hdr[`IPR_CX_WIDE];
  wire [7:0] adm_mask = adm_ctx_hdr[`IPR_CX_SMASK];
  wire [1:0] adm_fdm = adm_ctx_hdr[`IPR_CX_FDM_LOG2];

  function automatic logic mode(input logic [1:0] scs, input logic [1:0] lcode, input logic wide);
    return adm_ctx_wr && adm_scs == scs && adm_lcode == lcode && adm_wide == wide;
  endfunction

  // strobe succession
  logic       strobe_seen;
  logic [9:0] strobe_sfn;
  logic [4:0] strobe_slot;
  logic       commit_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_seen <= 1'b0;
      commit_waiting <= 1'b0;
    end else begin
      if (slot_strobe) begin
        strobe_seen <= 1'b1;
        strobe_sfn <= slot_sfn;
        strobe_slot <= slot_num;
      end
      if (commit_write) commit_waiting <= 1'b1;
      else if (slot_strobe) commit_waiting <= 1'b0;
    end
  end

  wire [4:0] next_slot = strobe_slot == LAST_SLOT ? 5'd0 : strobe_slot + 5'd1;
  wire [9:0] next_sfn = strobe_slot == LAST_SLOT ? strobe_sfn + 10'd1 : strobe_sfn;
  wire time_jump = slot_strobe && strobe_seen && (slot_sfn != next_sfn || slot_num != next_slot);

  // stream drift against the nominal rate since the last first-of-slot sample
  logic [`IPR_NSTREAM-1:0] stream_aligned;
  logic [`IPR_NSTREAM-1:0] stream_gap;
  logic [`IPR_NSTREAM-1:0] stream_overflow;
  logic [`IPR_NSTREAM-1:0] stream_slip;
  int stream_samples[`IPR_NSTREAM];
  int stream_clocks[`IPR_NSTREAM];

  always_ff @(posedge clk) begin
    for (int s = 0; s < `IPR_NSTREAM; s++) begin
      stream_gap[s] <= 1'b0;
      stream_overflow[s] <= 1'b0;
      stream_slip[s] <= 1'b0;
      if (!rst_n) begin
        stream_aligned[s] <= 1'b0;
      end else if (s_axis_rx_tvalid[s] && s_axis_rx_tready[s] && s_axis_rx_tuser[s]) begin
        stream_slip[s] <= stream_aligned[s] && stream_samples[s] != SLOT_SAMPLES;
        stream_aligned[s] <= 1'b1;
        stream_samples[s] <= 1;
        stream_clocks[s] <= 0;
      end else if (stream_aligned[s]) begin
        stream_clocks[s] <= stream_clocks[s] + 1;
        if (s_axis_rx_tvalid[s] && s_axis_rx_tready[s]) begin
          stream_samples[s] <= stream_samples[s] + 1;
          stream_gap[s] <= stream_clocks[s] / 4 - stream_samples[s] > STREAM_DRIFT;
          stream_overflow[s] <= stream_samples[s] - stream_clocks[s] / 4 > STREAM_DRIFT;
        end
      end
    end
  end

  // roots of the preamble tables, and an NCS of zero in the next token
  logic [5:0] pre_root[`IPR_NCTX][64];
  logic       ncs_zero;

  always_ff @(posedge clk) begin
    if (adm_pt_we) pre_root[adm_pt_addr[9:6]][adm_pt_addr[5:0]] <= adm_pt_data[`IPR_PT_ROOT];
    if (!rst_n || token_push) ncs_zero <= 1'b0;
    else if (adm_pt_we && adm_pt_data[`IPR_PT_NCS] == 0) ncs_zero <= 1'b1;
  end

  // detections per root within one frequency occasion
  logic [63:0] root_detected;
  logic        root_repeat;

  always_ff @(posedge clk) begin
    root_repeat <= 1'b0;
    if (!rst_n || dr_fo_valid) begin
      root_detected <= '0;
    end else if (dr_valid && dr_detect) begin
      root_detected[pre_root[dr_tag][dr_pre]] <= 1'b1;
      root_repeat <= root_detected[pre_root[dr_tag][dr_pre]];
    end
  end

  // format classes and mode rows
  cp_class_short: cover property (@(posedge clk) adm_ctx_wr && !adm_ctx_hdr[`IPR_CX_LONG]);
  cp_class_long: cover property (@(posedge clk) adm_ctx_wr && adm_ctx_hdr[`IPR_CX_LONG]);
  cp_mode_1k25_839: cover property (@(posedge clk) mode(`IPR_SCS_1K25, `IPR_L_839, 0));
  cp_mode_5k_839: cover property (@(posedge clk) mode(`IPR_SCS_5K, `IPR_L_839, 0));
  cp_mode_5k_839_wide: cover property (@(posedge clk) mode(`IPR_SCS_5K, `IPR_L_839, 1));
  cp_mode_15k_139: cover property (@(posedge clk) mode(`IPR_SCS_15K, `IPR_L_139, 0));
  cp_mode_15k_1151: cover property (@(posedge clk) mode(`IPR_SCS_15K, `IPR_L_1151, 0));
  cp_mode_15k_1151_wide: cover property (@(posedge clk) mode(`IPR_SCS_15K, `IPR_L_1151, 1));
  cp_mode_30k_139: cover property (@(posedge clk) mode(`IPR_SCS_30K, `IPR_L_139, 0));
  cp_mode_30k_571: cover property (@(posedge clk) mode(`IPR_SCS_30K, `IPR_L_571, 0));
  cp_mode_30k_571_wide: cover property (@(posedge clk) mode(`IPR_SCS_30K, `IPR_L_571, 1));

  // admission outcomes
  cp_reject_invalid: cover property (@(posedge clk)
      token_push && !token_accept && token_reason == `IPR_RR_INVALID);
  cp_reject_region: cover property (@(posedge clk)
      token_push && !token_accept && token_reason == `IPR_RR_REGION);
  cp_reject_late: cover property (@(posedge clk)
      token_push && !token_accept && token_reason == `IPR_RR_LATE);
  cp_reject_order: cover property (@(posedge clk)
      token_push && !token_accept && token_reason == `IPR_RR_ORDER);
  cp_reject_budget: cover property (@(posedge clk)
      token_push && !token_accept && token_reason == `IPR_RR_BUDGET);
  cp_fdm_1: cover property (@(posedge clk) adm_ctx_wr && adm_fdm == 2'd0);
  cp_fdm_2: cover property (@(posedge clk) adm_ctx_wr && adm_fdm == 2'd1);
  cp_fdm_4: cover property (@(posedge clk) adm_ctx_wr && adm_fdm == 2'd2);
  cp_fdm_8: cover property (@(posedge clk) adm_ctx_wr && adm_fdm == 2'd3);
  cp_mask_1_stream: cover property (@(posedge clk) adm_ctx_wr && $countones(adm_mask) == 1);
  cp_mask_8_streams: cover property (@(posedge clk) adm_ctx_wr && adm_mask == 8'hFF);
  cp_ncs_zero: cover property (@(posedge clk) token_push && token_accept && ncs_zero);

  // error records
  cp_record_dropped: cover property (@(posedge clk) record_head && record_reason == `IPR_RR_DROPPED);
  cp_record_stream: cover property (@(posedge clk) record_head && record_reason == `IPR_RR_STREAM);
  cp_record_timejump: cover property (@(posedge clk)
      record_head && record_reason == `IPR_RR_TIMEJUMP);

  // time and streams
  cp_time_jump: cover property (@(posedge clk) disable iff (!rst_n) time_jump);
  cp_stream_gap: cover property (@(posedge clk) disable iff (!rst_n) |stream_gap);
  cp_stream_overflow: cover property (@(posedge clk) disable iff (!rst_n) |stream_overflow);
  cp_stream_slip: cover property (@(posedge clk) disable iff (!rst_n) |stream_slip);
  cp_ingest_damage: cover property (@(posedge clk) disable iff (!rst_n) ing_valid && |ing_bad);

  // memory side
  cp_ring_full_wait: cover property (@(posedge clk) status_read && s_axil_rdata[STATUS_RPT_WAIT]);
  cp_bresp_error: cover property (@(posedge clk) record_done && m_axi_bresp != 2'b00);
  cp_rresp_error: cover property (@(posedge clk)
      m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

  // resets and commits under load
  cp_soft_reset_in_traffic: cover property (@(posedge clk) soft_reset_write && busy);
  cp_rst_n_in_traffic: cover property (@(posedge clk) !rst_n && busy);
  cp_commit_with_queue: cover property (@(posedge clk)
      disable iff (!rst_n) slot_strobe && commit_waiting && busy);
  cp_commit_held: cover property (@(posedge clk) status_read && s_axil_rdata[STATUS_COMMIT_HELD]);

  // detector
  cp_two_detections_one_root: cover property (@(posedge clk) disable iff (!rst_n) root_repeat);

endmodule

bind ipr_top ipr_cov_points u_cov_points (.*);
