`include "ipr_defs.vh"

module ipr_report_writer #(
    parameter TOK_LOG2 = 5
) (
    input  wire                               clk,
    input  wire                               rst_n,
    output wire [           `IPR_AXI_IDW-1:0] m_axi_awid,
    output wire [            `IPR_AXI_AW-1:0] m_axi_awaddr,
    output wire [         `IPR_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [        `IPR_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [       `IPR_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                               m_axi_awlock,
    output wire [       `IPR_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [        `IPR_AXI_PROT_W-1:0] m_axi_awprot,
    output wire [         `IPR_AXI_QOS_W-1:0] m_axi_awqos,
    output wire                               m_axi_awvalid,
    input  wire                               m_axi_awready,
    output wire [            `IPR_AXI_DW-1:0] m_axi_wdata,
    output wire [          `IPR_AXI_DW/8-1:0] m_axi_wstrb,
    output wire                               m_axi_wlast,
    output wire                               m_axi_wvalid,
    input  wire                               m_axi_wready,
    input  wire [           `IPR_AXI_IDW-1:0] m_axi_bid,
    input  wire [        `IPR_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                               m_axi_bvalid,
    output wire                               m_axi_bready,
    input  wire [            `IPR_AXI_AW-1:0] cfg_base,
    input  wire [       `IPR_RING_LOG2_W-1:0] cfg_size_log2,
    input  wire [      `IPR_RING_INDEX_W-1:0] cfg_cons,
    input  wire                               soft_stop,
    input  wire                               tok_valid,
    output wire                               tok_ready,
    input  wire [              `IPR_TK_W-1:0] tok_data,
    input  wire                               dr_valid,
    input  wire [             `IPR_TAG_W-1:0] dr_tag,
    input  wire [              `IPR_FO_W-1:0] dr_fo,
    input  wire [       `IPR_PRE_INDEX_W-1:0] dr_pre,
    input  wire                               dr_detect,
    input  wire [           `IPR_DELAY_W-1:0] dr_delay,
    input  wire [           `IPR_POWER_W-1:0] dr_power,
    input  wire                               dr_cancel,
    input  wire                               dr_fo_valid,
    input  wire [             `IPR_TAG_W-1:0] dr_fo_tag,
    input  wire [              `IPR_FO_W-1:0] dr_fo_index,
    input  wire [           `IPR_POWER_W-1:0] dr_noise,
    input  wire [             `IPR_EXP_W-1:0] dr_exp,
    input  wire [           `IPR_POWER_W-1:0] dr_noise1,
    input  wire [             `IPR_EXP_W-1:0] dr_exp1,
    input  wire [              `IPR_NCTX-1:0] st_ctx_done,
    input  wire [              `IPR_NCTX-1:0] st_ctx_bad,
    input  wire [`IPR_NCTX*`IPR_REASON_W-1:0] st_ctx_reason,
    output wire                               rel_valid,
    output wire [             `IPR_TAG_W-1:0] rel_tag,
    output wire [      `IPR_RING_INDEX_W-1:0] st_prod,
    output wire                               st_wait,
    output wire                               ev_record,
    output wire                               ev_write_err,
    output wire                               ev_drop,
    output wire                               axi_idle
);

  localparam DW = `IPR_AXI_DW;
  localparam TW = `IPR_TAG_W;
  localparam NSLOT = 16;
  localparam SW = 4;
  localparam QW = TOK_LOG2;
  localparam [`IPR_AXI_LEN_W-1:0] AWLEN = `IPR_REC_BEATS - 1;

  // token queue to record store
  wire tok_push;
  wire [QW-1:0] tok_pos;
  wire drop_set;
  wire [QW-1:0] drop_pos;
  wire [`IPR_NCTX-1:0] ctx_done;

  // slot lookup for the record header
  wire [TW-1:0] look_tag;
  wire [`IPR_FO_W-1:0] look_fo;
  wire look_mapped;
  wire look_started;
  wire [SW-1:0] look_slot;
  wire [`IPR_NPRE_W-1:0] look_npre;
  wire [`IPR_NPRE_W-1:0] look_ndet;
  wire [`IPR_POWER_W-1:0] look_noise;
  wire [`IPR_EXP_W-1:0] look_exp;
  wire [`IPR_POWER_W-1:0] look_noise1;
  wire [`IPR_EXP_W-1:0] look_exp1;

  // prepared record
  wire prep_valid;
  wire [DW-1:0] prep_hdr0;
  wire [DW-1:0] prep_hdr1;
  wire prep_use_buf;
  wire [SW-1:0] prep_slot;
  wire [`IPR_NPRE_W-1:0] prep_npre;
  wire prep_free_slot;
  wire prep_credit;
  wire prep_release;
  wire [TW-1:0] prep_tag;
  wire launch;

  // buffer reads, slot returns and releases
  wire buf_rd_en;
  wire [`IPR_RBUF_ADDR_W-1:0] buf_rd_addr;
  wire [`IPR_AXI_DW-1:0] buf_rd_data;
  wire slot_return;
  wire [SW-1:0] return_slot;
  wire credit_return;
  wire b_release;
  wire [TW-1:0] b_release_tag;

  ipr_rw_queue #(
      .SW(SW),
      .QW(QW)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .tok_valid     (tok_valid),
      .tok_ready     (tok_ready),
      .tok_data      (tok_data),
      .tok_push      (tok_push),
      .tok_pos       (tok_pos),
      .drop_set      (drop_set),
      .drop_pos      (drop_pos),
      .ctx_done      (ctx_done),
      .st_ctx_bad    (st_ctx_bad),
      .st_ctx_reason (st_ctx_reason),
      .look_tag      (look_tag),
      .look_fo       (look_fo),
      .look_mapped   (look_mapped),
      .look_started  (look_started),
      .look_slot     (look_slot),
      .look_npre     (look_npre),
      .look_ndet     (look_ndet),
      .look_noise    (look_noise),
      .look_exp      (look_exp),
      .look_noise1   (look_noise1),
      .look_exp1     (look_exp1),
      .prep_valid    (prep_valid),
      .prep_hdr0     (prep_hdr0),
      .prep_hdr1     (prep_hdr1),
      .prep_use_buf  (prep_use_buf),
      .prep_slot     (prep_slot),
      .prep_npre     (prep_npre),
      .prep_free_slot(prep_free_slot),
      .prep_credit   (prep_credit),
      .prep_release  (prep_release),
      .prep_tag      (prep_tag),
      .launch        (launch)
  );

  ipr_rw_store #(
      .NSLOT(NSLOT),
      .SW   (SW),
      .QW   (QW)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .tok_push     (tok_push),
      .tok_pos      (tok_pos),
      .tok_accept   (tok_data[`IPR_TK_ACCEPT]),
      .tok_tag      (tok_data[`IPR_TK_TAG]),
      .tok_fdm      (tok_data[`IPR_TK_FDM_LOG2]),
      .dr_valid     (dr_valid),
      .dr_tag       (dr_tag),
      .dr_fo        (dr_fo),
      .dr_pre       (dr_pre),
      .dr_detect    (dr_detect),
      .dr_delay     (dr_delay),
      .dr_power     (dr_power),
      .dr_cancel    (dr_cancel),
      .dr_fo_valid  (dr_fo_valid),
      .dr_fo_tag    (dr_fo_tag),
      .dr_fo_index  (dr_fo_index),
      .dr_noise     (dr_noise),
      .dr_exp       (dr_exp),
      .dr_noise1    (dr_noise1),
      .dr_exp1      (dr_exp1),
      .st_ctx_done  (st_ctx_done),
      .ctx_done     (ctx_done),
      .drop_set     (drop_set),
      .drop_pos     (drop_pos),
      .look_tag     (look_tag),
      .look_fo      (look_fo),
      .look_mapped  (look_mapped),
      .look_started (look_started),
      .look_slot    (look_slot),
      .look_npre    (look_npre),
      .look_ndet    (look_ndet),
      .look_noise   (look_noise),
      .look_exp     (look_exp),
      .look_noise1  (look_noise1),
      .look_exp1    (look_exp1),
      .buf_rd_en    (buf_rd_en),
      .buf_rd_addr  (buf_rd_addr),
      .buf_rd_data  (buf_rd_data),
      .slot_return  (slot_return),
      .return_slot  (return_slot),
      .credit_return(credit_return),
      .b_release    (b_release),
      .b_release_tag(b_release_tag),
      .rel_valid    (rel_valid),
      .rel_tag      (rel_tag),
      .ev_drop      (ev_drop)
  );

  ipr_rw_issue #(
      .SW(SW)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .cfg_base      (cfg_base),
      .cfg_size_log2 (cfg_size_log2),
      .cfg_cons      (cfg_cons),
      .soft_stop     (soft_stop),
      .prep_valid    (prep_valid),
      .prep_hdr0     (prep_hdr0),
      .prep_hdr1     (prep_hdr1),
      .prep_use_buf  (prep_use_buf),
      .prep_slot     (prep_slot),
      .prep_npre     (prep_npre),
      .prep_free_slot(prep_free_slot),
      .prep_credit   (prep_credit),
      .prep_release  (prep_release),
      .prep_tag      (prep_tag),
      .launch        (launch),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_addr   (buf_rd_addr),
      .buf_rd_data   (buf_rd_data),
      .slot_return   (slot_return),
      .return_slot   (return_slot),
      .credit_return (credit_return),
      .b_release     (b_release),
      .b_release_tag (b_release_tag),
      .st_prod       (st_prod),
      .st_wait       (st_wait),
      .ev_record     (ev_record),
      .ev_write_err  (ev_write_err),
      .axi_idle      (axi_idle)
  );

  assign m_axi_awid = {`IPR_AXI_IDW{1'b0}};
  assign m_axi_awlen = AWLEN;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_awqos = 4'd0;
  assign m_axi_wstrb = {(DW / 8) {1'b1}};

  // every burst uses id 0
  wire unused_ok = &{1'b0, m_axi_bid};

endmodule
