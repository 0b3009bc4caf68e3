`include "ipr_defs.vh"

module ipr_top (
    input wire clk,
    input wire rst_n,

    // register slave
    input  wire [   `IPR_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [`IPR_AXI_PROT_W-1:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [   `IPR_AXIL_DW-1:0] s_axil_wdata,
    input  wire [ `IPR_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [`IPR_AXI_RESP_W-1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [   `IPR_AXIL_AW-1:0] s_axil_araddr,
    input  wire [`IPR_AXI_PROT_W-1:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [   `IPR_AXIL_DW-1:0] s_axil_rdata,
    output wire [`IPR_AXI_RESP_W-1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    // memory master
    output wire [    `IPR_AXI_IDW-1:0] m_axi_awid,
    output wire [     `IPR_AXI_AW-1:0] m_axi_awaddr,
    output wire [  `IPR_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `IPR_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`IPR_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                        m_axi_awlock,
    output wire [`IPR_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [ `IPR_AXI_PROT_W-1:0] m_axi_awprot,
    output wire [  `IPR_AXI_QOS_W-1:0] m_axi_awqos,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [     `IPR_AXI_DW-1:0] m_axi_wdata,
    output wire [   `IPR_AXI_DW/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [    `IPR_AXI_IDW-1:0] m_axi_bid,
    input  wire [ `IPR_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [    `IPR_AXI_IDW-1:0] m_axi_arid,
    output wire [     `IPR_AXI_AW-1:0] m_axi_araddr,
    output wire [  `IPR_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `IPR_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`IPR_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                        m_axi_arlock,
    output wire [`IPR_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [ `IPR_AXI_PROT_W-1:0] m_axi_arprot,
    output wire [  `IPR_AXI_QOS_W-1:0] m_axi_arqos,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [    `IPR_AXI_IDW-1:0] m_axi_rid,
    input  wire [     `IPR_AXI_DW-1:0] m_axi_rdata,
    input  wire [ `IPR_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,

    // sample streams, stream s in bits [32*s+31:32*s]
    input  wire [`IPR_NSTREAM*`IPR_IQ_W-1:0] s_axis_rx_tdata,
    input  wire [   `IPR_NSTREAM-1:0] s_axis_rx_tuser,
    input  wire [   `IPR_NSTREAM-1:0] s_axis_rx_tvalid,
    output wire [   `IPR_NSTREAM-1:0] s_axis_rx_tready,

    // slot strobe
    input wire                   slot_strobe,
    input wire [ `IPR_SFN_W-1:0] slot_sfn,
    input wire [`IPR_SLOT_W-1:0] slot_num,

    output wire irq
);

  localparam TW = `IPR_TAG_W;
  localparam CXW = `IPR_CX_W;
  localparam AXW = `IPR_AX_W;

  // resets and control
  wire                                core_rst_n;
  wire                                soft_stop;
  wire                                fetch_axi_idle;
  wire                                writer_axi_idle;
  wire                                axi_idle = fetch_axi_idle & writer_axi_idle;
  wire                                commit_idle;

  // configuration
  wire                                cfg_enable;
  wire [             `IPR_AXI_AW-1:0] cfg_desc_base;
  wire [        `IPR_RING_LOG2_W-1:0] cfg_desc_size_log2;
  wire [       `IPR_RING_INDEX_W-1:0] cfg_desc_prod;
  wire                                cfg_qreset;
  wire [             `IPR_AXI_AW-1:0] cfg_rpt_base;
  wire [        `IPR_RING_LOG2_W-1:0] cfg_rpt_size_log2;
  wire [       `IPR_RING_INDEX_W-1:0] cfg_rpt_cons;
  wire [               `IPR_SH_W-1:0] shadow_act;

  // status and events
  wire [       `IPR_RING_INDEX_W-1:0] st_desc_cons;
  wire                                st_desc_halt;
  wire [       `IPR_RING_INDEX_W-1:0] st_rpt_prod;
  wire                                st_rpt_wait;
  wire                                ev_record;
  wire                                ev_desc_err;
  wire                                ev_write_err;
  wire [            `IPR_NSTREAM-1:0] ev_stream_err;
  wire [            `IPR_NSTREAM-1:0] ev_slip;
  wire                                ev_drop;
  wire                                ev_accept;
  wire                                ev_reject;
  wire                                ev_strobe_err;

  // time base
  wire                                tm_locked;
  wire                                tm_strobe;
  wire                                tm_jump;
  wire                                tm_round;
  wire [            `IPR_PHASE_W-1:0] tm_phase;
  wire [             `IPR_TIME_W-1:0] tm_count;
  wire [              `IPR_SFN_W-1:0] tm_sfn;
  wire [             `IPR_SLOT_W-1:0] tm_slot;
  wire [      `IPR_SLOT_SAMPLE_W-1:0] tm_sample;
  wire [     `IPR_FRAME_SAMPLE_W-1:0] tm_fsample;

  // descriptors
  wire                                desc_valid;
  wire                                desc_ready;
  wire [             `IPR_AXI_DW-1:0] desc_data;
  wire                                desc_last;
  wire [       `IPR_RING_INDEX_W-1:0] desc_index;
  wire                                fetch_idle;

  // admission to contexts, tokens and arming
  wire                                ctx_free_valid;
  wire [                      TW-1:0] ctx_free_tag;
  wire                                ctx_all_free;
  wire                                adm_ctx_wr;
  wire [                      TW-1:0] adm_ctx_tag;
  wire [                     CXW-1:0] adm_ctx_hdr;
  wire                                adm_rt_we;
  wire                                adm_rt_flush;
  wire [          `IPR_RT_ADDR_W-1:0] adm_rt_addr;
  wire [               `IPR_RT_W-1:0] adm_rt_data;
  wire                                adm_pt_we;
  wire                                adm_pt_flush;
  wire [          `IPR_PT_ADDR_W-1:0] adm_pt_addr;
  wire [               `IPR_PT_W-1:0] adm_pt_data;
  wire                                adm_idle;
  wire                                tok_valid;
  wire                                tok_ready;
  wire [               `IPR_TK_W-1:0] tok_data;
  wire                                arm_valid;
  wire                                arm_ready;
  wire [                      TW-1:0] arm_tag;
  wire [             `IPR_TIME_W-1:0] arm_time;
  wire                                arm_fire;
  wire [                      TW-1:0] arm_fire_tag;
  wire                                cancel_valid;
  wire [                      TW-1:0] cancel_tag;
  wire [           `IPR_REASON_W-1:0] cancel_reason;

  // context read ports, each with the fields of its reader
  wire [                      TW-1:0] band_rd_tag;
  wire [               `IPR_HB_W-1:0] band_rd_hdr;
  wire [                      TW-1:0] window_rd_tag;
  wire [               `IPR_HW_W-1:0] window_rd_hdr;
  wire [                      TW-1:0] extract_rd_tag;
  wire [               `IPR_HS_W-1:0] extract_rd_hdr;
  wire [                      TW-1:0] corr_rd_tag;
  wire [               `IPR_HC_W-1:0] corr_rd_hdr;
  wire [                      TW-1:0] det_rd_tag;
  wire [               `IPR_HD_W-1:0] det_rd_hdr;
  wire [                     AXW-1:0] det_rd_ax;
  wire [               `IPR_HX_W-1:0] cx_rd_hdr;
  wire                                bad_set;
  wire [                      TW-1:0] bad_tag;
  wire [               `IPR_NCTX-1:0] st_ctx_done;
  wire [               `IPR_NCTX-1:0] st_ctx_bad;
  wire [ `IPR_NCTX*`IPR_REASON_W-1:0] st_ctx_reason;
  wire                                rel_valid;
  wire [                      TW-1:0] rel_tag;
  wire                                rt_rd_en;
  wire [          `IPR_RT_ADDR_W-1:0] rt_rd_addr;
  wire [               `IPR_RT_W-1:0] rt_rd_data;
  wire                                pt_rd_en;
  wire [          `IPR_PT_ADDR_W-1:0] pt_rd_addr;
  wire [               `IPR_PT_W-1:0] pt_rd_data;

  // ingest lanes
  wire                                ing_valid;
  wire [            `IPR_PHASE_W-1:0] ing_phase;
  wire [    `IPR_NLANE*`IPR_IQ_W-1:0] ing_data;
  wire [              `IPR_NLANE-1:0] ing_bad;
  wire [             `IPR_TIME_W-1:0] ing_time;

  // decimated samples
  wire [              `IPR_NLANE-1:0] bx_valid;
  wire [`IPR_NLANE*`IPR_STREAM_W-1:0] bx_stream;
  wire [             4*`IPR_BX_W-1:0] bx_data;
  wire [  `IPR_NLANE*`IPR_KEPT_W-1:0] bx_index;
  wire [                      TW-1:0] bx_tag;
  wire                                bx_idle;

  // forward transform in and out
  wire                                fin_valid;
  wire                                fin_ready;
  wire [         8*`IPR_FFT_IN_W-1:0] fin_data;
  wire                                fin_first;
  wire                                fin_last;
  wire [                      TW-1:0] fin_tag;
  wire [           `IPR_STREAM_W-1:0] fin_stream;
  wire [         `IPR_FFT_LOG2_W-1:0] fin_log2n;
  wire [              `IPR_EXP_W-1:0] fin_exp;
  wire                                fout_valid;
  wire [        8*`IPR_FFT_OUT_W-1:0] fout_data;
  wire [            4*`IPR_BIN_W-1:0] fout_bin;
  wire                                fout_first;
  wire                                fout_last;
  wire [                      TW-1:0] fout_tag;
  wire [           `IPR_STREAM_W-1:0] fout_stream;
  wire [         `IPR_FFT_LOG2_W-1:0] fout_log2n;
  wire [              `IPR_EXP_W-1:0] fout_exp;

  // root sequences
  wire                                rg_req_valid;
  wire                                rg_req_ready;
  wire [                      TW-1:0] rg_req_tag;
  wire [        `IPR_ROOT_SLOT_W-1:0] rg_req_root;
  wire [            `IPR_LCODE_W-1:0] rg_req_lcode;
  wire                                rg_valid;
  wire                                rg_ready;
  wire [           8*`IPR_ROOT_W-1:0] rg_data;
  wire                                rg_last;
  wire                                cr_rg_req_valid;
  wire                                cr_rg_req_ready;
  wire [                      TW-1:0] cr_rg_req_tag;
  wire [        `IPR_ROOT_SLOT_W-1:0] cr_rg_req_root;
  wire [            `IPR_LCODE_W-1:0] cr_rg_req_lcode;
  wire                                cr_rg_valid;
  wire                                cr_rg_ready;
  wire [           8*`IPR_ROOT_W-1:0] cr_rg_data;
  wire                                cr_rg_last;

  // canceller
  wire                                cf_valid;
  wire [                      TW-1:0] cf_tag;
  wire [                      TW-1:0] cx_rd_tag;
  wire                                cx_rd_en;
  wire                                cx_rd_half;
  wire [           `IPR_STREAM_W-1:0] cx_rd_stream;
  wire [        `IPR_SPEC_ADDR_W-1:0] cx_rd_addr;
  wire [      4*2*`IPR_FFT_OUT_W-1:0] cx_rd_data;
  wire [                         3:0] cx_wr_en;
  wire                                cx_wr_half;
  wire [           `IPR_STREAM_W-1:0] cx_wr_stream;
  wire [      4*`IPR_SPEC_ADDR_W-1:0] cx_wr_addr;
  wire [      4*2*`IPR_FFT_OUT_W-1:0] cx_wr_data;
  wire                                cx_sh_valid;
  wire [                      TW-1:0] cx_sh_tag;
  wire [               `IPR_FO_W-1:0] cx_sh_fo;
  wire [           `IPR_STREAM_W-1:0] cx_sh_stream;
  wire [            `IPR_SHIFT_W-1:0] cx_sh_value;
  wire                                cx_done_valid;
  wire [                      TW-1:0] cx_done_tag;
  wire                                cx_rg_req_valid;
  wire                                cx_rg_req_ready;
  wire [                      TW-1:0] cx_rg_req_tag;
  wire [        `IPR_ROOT_SLOT_W-1:0] cx_rg_req_root;
  wire [            `IPR_LCODE_W-1:0] cx_rg_req_lcode;
  wire                                cx_rg_valid;
  wire                                cx_rg_ready;
  wire [           8*`IPR_ROOT_W-1:0] cx_rg_data;
  wire                                cx_rg_last;
  wire                                sel_valid;
  wire                                sel_ready;
  wire [                      TW-1:0] sel_tag;
  wire [               `IPR_FO_W-1:0] sel_fo;
  wire [         `IPR_SEL_SLOT_W-1:0] sel_slot;
  wire                                sel_hit;
  wire [        `IPR_ROOT_SLOT_W-1:0] sel_root;
  wire [           `IPR_POS256_W-1:0] sel_pos;
  wire                                sel_last;
  wire                                pf_pass;

  // profiles
  wire                                pf_valid;
  wire                                pf_ready;
  wire [                      TW-1:0] pf_tag;
  wire [               `IPR_FO_W-1:0] pf_fo;
  wire [        `IPR_ROOT_SLOT_W-1:0] pf_root;
  wire [          `IPR_PB_ADDR_W-1:0] pf_base;
  wire [         `IPR_FFT_LOG2_W-1:0] pf_log2n;
  wire [              `IPR_EXP_W-1:0] pf_exp;
  wire [         `IPR_PROF_SUM_W-1:0] pf_sum;
  wire                                pf_last;
  wire                                pf_done;
  wire                                pb_rd_en;
  wire [          `IPR_PB_ADDR_W-1:0] pb_rd_addr;
  wire [           4*`IPR_PROF_W-1:0] pb_rd_data;

  // detector results
  wire                                dr_valid;
  wire [                      TW-1:0] dr_tag;
  wire [               `IPR_FO_W-1:0] dr_fo;
  wire [        `IPR_PRE_INDEX_W-1:0] dr_pre;
  wire                                dr_detect;
  wire                                dr_cancel;
  wire [            `IPR_DELAY_W-1:0] dr_delay;
  wire [            `IPR_POWER_W-1:0] dr_power;
  wire                                dr_fo_valid;
  wire [                      TW-1:0] dr_fo_tag;
  wire [               `IPR_FO_W-1:0] dr_fo_index;
  wire [            `IPR_POWER_W-1:0] dr_noise;
  wire [              `IPR_EXP_W-1:0] dr_exp;
  wire [            `IPR_POWER_W-1:0] dr_noise1;
  wire [              `IPR_EXP_W-1:0] dr_exp1;
  wire                                dr_occ_done;
  wire [                      TW-1:0] dr_occ_tag;

  // The readers index the header layout, so each port is placed back at its
  // header positions and every field a reader does not take is zero.
  function [CXW-1:0] band_header(input [`IPR_HB_W-1:0] fields);
    begin
      band_header = {CXW{1'b0}};
      band_header[`IPR_CX_ARM_T] = fields[`IPR_HB_ARM_T];
      band_header[`IPR_CX_NCO] = fields[`IPR_HB_NCO];
      band_header[`IPR_CX_DEC] = fields[`IPR_HB_DEC];
      band_header[`IPR_CX_FFT_LOG2] = fields[`IPR_HB_FFT_LOG2];
      band_header[`IPR_CX_NREP] = fields[`IPR_HB_NREP];
      band_header[`IPR_CX_SMASK] = fields[`IPR_HB_SMASK];
    end
  endfunction

  function [CXW-1:0] window_header(input [`IPR_HW_W-1:0] fields);
    begin
      window_header = {CXW{1'b0}};
      window_header[`IPR_CX_FFT_LOG2] = fields[`IPR_HW_FFT_LOG2];
      window_header[`IPR_CX_NREP] = fields[`IPR_HW_NREP];
      window_header[`IPR_CX_SMASK] = fields[`IPR_HW_SMASK];
    end
  endfunction

  function [CXW-1:0] extract_header(input [`IPR_HS_W-1:0] fields);
    begin
      extract_header = {CXW{1'b0}};
      extract_header[`IPR_CX_BINS] = fields[`IPR_HS_BINS];
      extract_header[`IPR_CX_FDM_LOG2] = fields[`IPR_HS_FDM_LOG2];
      extract_header[`IPR_CX_LCODE] = fields[`IPR_HS_LCODE];
      extract_header[`IPR_CX_SMASK] = fields[`IPR_HS_SMASK];
      extract_header[`IPR_CX_HALF] = fields[`IPR_HS_HALF];
      extract_header[`IPR_CX_DOUBLE] = fields[`IPR_HS_DOUBLE];
    end
  endfunction

  function [CXW-1:0] corr_header(input [`IPR_HC_W-1:0] fields);
    begin
      corr_header = {CXW{1'b0}};
      corr_header[`IPR_CX_BINS] = fields[`IPR_HC_BINS];
      corr_header[`IPR_CX_FDM_LOG2] = fields[`IPR_HC_FDM_LOG2];
      corr_header[`IPR_CX_FFT_LOG2] = fields[`IPR_HC_FFT_LOG2];
      corr_header[`IPR_CX_IFFT_LOG2] = fields[`IPR_HC_IFFT_LOG2];
      corr_header[`IPR_CX_LCODE] = fields[`IPR_HC_LCODE];
      corr_header[`IPR_CX_NROOT] = fields[`IPR_HC_NROOT];
      corr_header[`IPR_CX_SMASK] = fields[`IPR_HC_SMASK];
      corr_header[`IPR_CX_K] = fields[`IPR_HC_K];
    end
  endfunction

  function [CXW-1:0] det_header(input [`IPR_HD_W-1:0] fields);
    begin
      det_header = {CXW{1'b0}};
      det_header[`IPR_CX_DEC] = fields[`IPR_HD_DEC];
      det_header[`IPR_CX_FFT_LOG2] = fields[`IPR_HD_FFT_LOG2];
      det_header[`IPR_CX_LCODE] = fields[`IPR_HD_LCODE];
      det_header[`IPR_CX_NPRE] = fields[`IPR_HD_NPRE];
      det_header[`IPR_CX_NROOT] = fields[`IPR_HD_NROOT];
      det_header[`IPR_CX_K] = fields[`IPR_HD_K];
    end
  endfunction

  wire [CXW-1:0] band_hdr = band_header(band_rd_hdr);
  wire [CXW-1:0] window_hdr = window_header(window_rd_hdr);
  wire [CXW-1:0] extract_hdr = extract_header(extract_rd_hdr);
  wire [CXW-1:0] corr_hdr = corr_header(corr_rd_hdr);
  wire [CXW-1:0] det_hdr = det_header(det_rd_hdr);

  assign commit_idle = fetch_idle & adm_idle & ctx_all_free;

  ipr_csr u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .irq               (irq),
      .core_rst_n        (core_rst_n),
      .soft_stop         (soft_stop),
      .axi_idle          (axi_idle),
      .commit_idle       (commit_idle),
      .tm_strobe         (tm_strobe),
      .cfg_enable        (cfg_enable),
      .cfg_desc_base     (cfg_desc_base),
      .cfg_desc_size_log2(cfg_desc_size_log2),
      .cfg_desc_prod     (cfg_desc_prod),
      .cfg_qreset        (cfg_qreset),
      .cfg_rpt_base      (cfg_rpt_base),
      .cfg_rpt_size_log2 (cfg_rpt_size_log2),
      .cfg_rpt_cons      (cfg_rpt_cons),
      .shadow_act        (shadow_act),
      .st_desc_cons      (st_desc_cons),
      .st_desc_halt      (st_desc_halt),
      .st_rpt_prod       (st_rpt_prod),
      .st_rpt_wait       (st_rpt_wait),
      .st_locked         (tm_locked),
      .ev_record         (ev_record),
      .ev_desc_err       (ev_desc_err),
      .ev_write_err      (ev_write_err),
      .ev_stream_err     (ev_stream_err),
      .ev_slip           (ev_slip),
      .ev_drop           (ev_drop),
      .ev_accept         (ev_accept),
      .ev_reject         (ev_reject),
      .ev_timejump       (tm_jump),
      .ev_strobe_err     (ev_strobe_err)
  );

  ipr_desc_fetch u_desc_fetch (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .cfg_enable   (cfg_enable),
      .cfg_base     (cfg_desc_base),
      .cfg_size_log2(cfg_desc_size_log2),
      .cfg_prod     (cfg_desc_prod),
      .cfg_qreset   (cfg_qreset),
      .soft_stop    (soft_stop),
      .st_cons      (st_desc_cons),
      .st_halt      (st_desc_halt),
      .ev_desc_err  (ev_desc_err),
      .axi_idle     (fetch_axi_idle),
      .fetch_idle   (fetch_idle),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc_data    (desc_data),
      .desc_last    (desc_last),
      .desc_index   (desc_index)
  );

  ipr_admission u_admission (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .soft_stop     (soft_stop),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_data     (desc_data),
      .desc_last     (desc_last),
      .desc_index    (desc_index),
      .shadow_act    (shadow_act),
      .tm_locked     (tm_locked),
      .tm_jump       (tm_jump),
      .tm_count      (tm_count),
      .tm_sfn        (tm_sfn),
      .tm_fsample    (tm_fsample),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_tag  (ctx_free_tag),
      .ctx_wr        (adm_ctx_wr),
      .ctx_tag       (adm_ctx_tag),
      .ctx_hdr       (adm_ctx_hdr),
      .rt_we         (adm_rt_we),
      .rt_addr       (adm_rt_addr),
      .rt_data       (adm_rt_data),
      .rt_flush      (adm_rt_flush),
      .pt_we         (adm_pt_we),
      .pt_addr       (adm_pt_addr),
      .pt_data       (adm_pt_data),
      .pt_flush      (adm_pt_flush),
      .tok_valid     (tok_valid),
      .tok_ready     (tok_ready),
      .tok_data      (tok_data),
      .arm_valid     (arm_valid),
      .arm_ready     (arm_ready),
      .arm_tag       (arm_tag),
      .arm_time      (arm_time),
      .arm_fire      (arm_fire),
      .cancel_valid  (cancel_valid),
      .ev_accept     (ev_accept),
      .ev_reject     (ev_reject),
      .adm_idle      (adm_idle)
  );

  ipr_ctx_table u_ctx_table (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .free_valid    (ctx_free_valid),
      .free_tag      (ctx_free_tag),
      .all_free      (ctx_all_free),
      .wr            (adm_ctx_wr),
      .wr_tag        (adm_ctx_tag),
      .wr_hdr        (adm_ctx_hdr),
      .rt_we         (adm_rt_we),
      .rt_addr       (adm_rt_addr),
      .rt_data       (adm_rt_data),
      .rt_flush      (adm_rt_flush),
      .pt_we         (adm_pt_we),
      .pt_addr       (adm_pt_addr),
      .pt_data       (adm_pt_data),
      .pt_flush      (adm_pt_flush),
      .arm_fire      (arm_fire),
      .arm_tag       (arm_fire_tag),
      .shadow_act    (shadow_act),
      .bad_set       (bad_set),
      .bad_tag       (bad_tag),
      .cancel_valid  (cancel_valid),
      .cancel_tag    (cancel_tag),
      .cancel_reason (cancel_reason),
      .done_set      (dr_occ_done),
      .done_tag      (dr_occ_tag),
      .rel_valid     (rel_valid),
      .rel_tag       (rel_tag),
      .band_rd_tag   (band_rd_tag),
      .band_rd_hdr   (band_rd_hdr),
      .window_rd_tag (window_rd_tag),
      .window_rd_hdr (window_rd_hdr),
      .extract_rd_tag(extract_rd_tag),
      .extract_rd_hdr(extract_rd_hdr),
      .corr_rd_tag   (corr_rd_tag),
      .corr_rd_hdr   (corr_rd_hdr),
      .det_rd_tag    (det_rd_tag),
      .det_rd_hdr    (det_rd_hdr),
      .det_rd_ax     (det_rd_ax),
      .cx_rd_tag     (cx_rd_tag),
      .cx_rd_hdr     (cx_rd_hdr),
      .rt_rd_en      (rt_rd_en),
      .rt_rd_addr    (rt_rd_addr),
      .rt_rd_data    (rt_rd_data),
      .pt_rd_en      (pt_rd_en),
      .pt_rd_addr    (pt_rd_addr),
      .pt_rd_data    (pt_rd_data),
      .st_done       (st_ctx_done),
      .st_bad        (st_ctx_bad),
      .st_reason     (st_ctx_reason)
  );

  ipr_slot_timer u_slot_timer (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .slot_strobe  (slot_strobe),
      .slot_sfn     (slot_sfn),
      .slot_num     (slot_num),
      .tm_locked    (tm_locked),
      .tm_strobe    (tm_strobe),
      .tm_jump      (tm_jump),
      .tm_round     (tm_round),
      .tm_phase     (tm_phase),
      .tm_count     (tm_count),
      .tm_sfn       (tm_sfn),
      .tm_slot      (tm_slot),
      .tm_sample    (tm_sample),
      .tm_fsample   (tm_fsample),
      .ev_strobe_err(ev_strobe_err),
      .arm_valid    (arm_valid),
      .arm_ready    (arm_ready),
      .arm_tag      (arm_tag),
      .arm_time     (arm_time),
      .arm_fire     (arm_fire),
      .arm_fire_tag (arm_fire_tag),
      .cancel_valid (cancel_valid),
      .cancel_tag   (cancel_tag),
      .cancel_reason(cancel_reason)
  );

  ipr_stream_ingest u_stream_ingest (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .soft_stop       (soft_stop),
      .tm_locked       (tm_locked),
      .tm_strobe       (tm_strobe),
      .tm_round        (tm_round),
      .tm_phase        (tm_phase),
      .tm_count        (tm_count),
      .tm_sample       (tm_sample),
      .ing_valid       (ing_valid),
      .ing_phase       (ing_phase),
      .ing_data        (ing_data),
      .ing_bad         (ing_bad),
      .ing_time        (ing_time),
      .ev_stream_err   (ev_stream_err),
      .ev_slip         (ev_slip)
  );

  ipr_band_extract u_band_extract (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .ing_valid (ing_valid),
      .ing_phase (ing_phase),
      .ing_data  (ing_data),
      .ing_bad   (ing_bad),
      .ing_time  (ing_time),
      .ing_slip  (ev_slip),
      .arm_fire  (arm_fire),
      .arm_tag   (arm_fire_tag),
      .ctx_rd_tag(band_rd_tag),
      .ctx_rd_hdr(band_hdr),
      .bad_set   (bad_set),
      .bad_tag   (bad_tag),
      .bx_valid  (bx_valid),
      .bx_stream (bx_stream),
      .bx_data   (bx_data),
      .bx_index  (bx_index),
      .bx_tag    (bx_tag),
      .bx_idle   (bx_idle)
  );

  ipr_cp_window u_cp_window (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .bx_valid  (bx_valid),
      .bx_stream (bx_stream),
      .bx_data   (bx_data),
      .bx_index  (bx_index),
      .bx_tag    (bx_tag),
      .ctx_rd_tag(window_rd_tag),
      .ctx_rd_hdr(window_hdr),
      .fin_valid (fin_valid),
      .fin_ready (fin_ready),
      .fin_data  (fin_data),
      .fin_first (fin_first),
      .fin_last  (fin_last),
      .fin_tag   (fin_tag),
      .fin_stream(fin_stream),
      .fin_log2n (fin_log2n),
      .fin_exp   (fin_exp)
  );

  ipr_fft u_fft (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .fin_valid  (fin_valid),
      .fin_ready  (fin_ready),
      .fin_data   (fin_data),
      .fin_first  (fin_first),
      .fin_last   (fin_last),
      .fin_tag    (fin_tag),
      .fin_stream (fin_stream),
      .fin_log2n  (fin_log2n),
      .fin_exp    (fin_exp),
      .fout_valid (fout_valid),
      .fout_data  (fout_data),
      .fout_bin   (fout_bin),
      .fout_first (fout_first),
      .fout_last  (fout_last),
      .fout_tag   (fout_tag),
      .fout_stream(fout_stream),
      .fout_log2n (fout_log2n),
      .fout_exp   (fout_exp)
  );

  ipr_corr_path u_corr_path (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .fout_valid   (fout_valid),
      .fout_data    (fout_data),
      .fout_bin     (fout_bin),
      .fout_first   (fout_first),
      .fout_last    (fout_last),
      .fout_tag     (fout_tag),
      .fout_stream  (fout_stream),
      .fout_log2n   (fout_log2n),
      .fout_exp     (fout_exp),
      .sc_rd_tag    (extract_rd_tag),
      .sc_rd_hdr    (extract_hdr),
      .cr_rd_tag    (corr_rd_tag),
      .cr_rd_hdr    (corr_hdr),
      .cf_valid     (cf_valid),
      .cf_tag       (cf_tag),
      .cx_sh_valid  (cx_sh_valid),
      .cx_sh_tag    (cx_sh_tag),
      .cx_sh_fo     (cx_sh_fo),
      .cx_sh_stream (cx_sh_stream),
      .cx_sh_value  (cx_sh_value),
      .cx_done_valid(cx_done_valid),
      .cx_done_tag  (cx_done_tag),
      .cx_rd_en     (cx_rd_en),
      .cx_rd_half   (cx_rd_half),
      .cx_rd_stream (cx_rd_stream),
      .cx_rd_addr   (cx_rd_addr),
      .cx_rd_data   (cx_rd_data),
      .cx_wr_en     (cx_wr_en),
      .cx_wr_half   (cx_wr_half),
      .cx_wr_stream (cx_wr_stream),
      .cx_wr_addr   (cx_wr_addr),
      .cx_wr_data   (cx_wr_data),
      .rg_req_valid (cr_rg_req_valid),
      .rg_req_ready (cr_rg_req_ready),
      .rg_req_tag   (cr_rg_req_tag),
      .rg_req_root  (cr_rg_req_root),
      .rg_req_lcode (cr_rg_req_lcode),
      .rg_valid     (cr_rg_valid),
      .rg_ready     (cr_rg_ready),
      .rg_data      (cr_rg_data),
      .rg_last      (cr_rg_last),
      .pf_valid     (pf_valid),
      .pf_ready     (pf_ready),
      .pf_tag       (pf_tag),
      .pf_fo        (pf_fo),
      .pf_root      (pf_root),
      .pf_base      (pf_base),
      .pf_log2n     (pf_log2n),
      .pf_exp       (pf_exp),
      .pf_sum       (pf_sum),
      .pf_last      (pf_last),
      .pf_pass      (pf_pass),
      .pf_done      (pf_done),
      .pb_rd_en     (pb_rd_en),
      .pb_rd_addr   (pb_rd_addr),
      .pb_rd_data   (pb_rd_data)
  );

  ipr_rg_share u_rg_share (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .cr_req_valid(cr_rg_req_valid),
      .cr_req_ready(cr_rg_req_ready),
      .cr_req_tag  (cr_rg_req_tag),
      .cr_req_root (cr_rg_req_root),
      .cr_req_lcode(cr_rg_req_lcode),
      .cr_valid    (cr_rg_valid),
      .cr_ready    (cr_rg_ready),
      .cr_data     (cr_rg_data),
      .cr_last     (cr_rg_last),
      .cx_req_valid(cx_rg_req_valid),
      .cx_req_ready(cx_rg_req_ready),
      .cx_req_tag  (cx_rg_req_tag),
      .cx_req_root (cx_rg_req_root),
      .cx_req_lcode(cx_rg_req_lcode),
      .cx_valid    (cx_rg_valid),
      .cx_ready    (cx_rg_ready),
      .cx_data     (cx_rg_data),
      .cx_last     (cx_rg_last),
      .rg_req_valid(rg_req_valid),
      .rg_req_ready(rg_req_ready),
      .rg_req_tag  (rg_req_tag),
      .rg_req_root (rg_req_root),
      .rg_req_lcode(rg_req_lcode),
      .rg_valid    (rg_valid),
      .rg_ready    (rg_ready),
      .rg_data     (rg_data),
      .rg_last     (rg_last)
  );

  ipr_canceller u_canceller (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .cx_rd_tag   (cx_rd_tag),
      .cx_rd_hdr   (cx_rd_hdr),
      .cf_valid    (cf_valid),
      .cf_tag      (cf_tag),
      .sel_valid   (sel_valid),
      .sel_ready   (sel_ready),
      .sel_tag     (sel_tag),
      .sel_fo      (sel_fo),
      .sel_slot    (sel_slot),
      .sel_hit     (sel_hit),
      .sel_root    (sel_root),
      .sel_pos     (sel_pos),
      .sel_last    (sel_last),
      .rg_req_valid(cx_rg_req_valid),
      .rg_req_ready(cx_rg_req_ready),
      .rg_req_tag  (cx_rg_req_tag),
      .rg_req_root (cx_rg_req_root),
      .rg_req_lcode(cx_rg_req_lcode),
      .rg_valid    (cx_rg_valid),
      .rg_ready    (cx_rg_ready),
      .rg_data     (cx_rg_data),
      .rg_last     (cx_rg_last),
      .st_rd_en    (cx_rd_en),
      .st_rd_half  (cx_rd_half),
      .st_rd_stream(cx_rd_stream),
      .st_rd_addr  (cx_rd_addr),
      .st_rd_data  (cx_rd_data),
      .st_wr_en    (cx_wr_en),
      .st_wr_half  (cx_wr_half),
      .st_wr_stream(cx_wr_stream),
      .st_wr_addr  (cx_wr_addr),
      .st_wr_data  (cx_wr_data),
      .sh_valid    (cx_sh_valid),
      .sh_tag      (cx_sh_tag),
      .sh_fo       (cx_sh_fo),
      .sh_stream   (cx_sh_stream),
      .sh_value    (cx_sh_value),
      .done_valid  (cx_done_valid),
      .done_tag    (cx_done_tag)
  );

  ipr_root_gen u_root_gen (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .req_valid (rg_req_valid),
      .req_ready (rg_req_ready),
      .req_tag   (rg_req_tag),
      .req_root  (rg_req_root),
      .req_lcode (rg_req_lcode),
      .rt_rd_en  (rt_rd_en),
      .rt_rd_addr(rt_rd_addr),
      .rt_rd_data(rt_rd_data),
      .out_valid (rg_valid),
      .out_ready (rg_ready),
      .out_data  (rg_data),
      .out_last  (rg_last)
  );

  ipr_detector #(
      .PT_LAT(3)
  ) u_detector (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .pf_valid   (pf_valid),
      .pf_ready   (pf_ready),
      .pf_tag     (pf_tag),
      .pf_fo      (pf_fo),
      .pf_root    (pf_root),
      .pf_base    (pf_base),
      .pf_log2n   (pf_log2n),
      .pf_exp     (pf_exp),
      .pf_sum     (pf_sum),
      .pf_last    (pf_last),
      .pf_pass    (pf_pass),
      .pf_done    (pf_done),
      .pb_rd_en   (pb_rd_en),
      .pb_rd_addr (pb_rd_addr),
      .pb_rd_data (pb_rd_data),
      .ctx_rd_tag (det_rd_tag),
      .ctx_rd_hdr (det_hdr),
      .ctx_rd_ax  (det_rd_ax),
      .pt_rd_en   (pt_rd_en),
      .pt_rd_addr (pt_rd_addr),
      .pt_rd_data (pt_rd_data),
      .sel_valid  (sel_valid),
      .sel_ready  (sel_ready),
      .sel_tag    (sel_tag),
      .sel_fo     (sel_fo),
      .sel_slot   (sel_slot),
      .sel_hit    (sel_hit),
      .sel_root   (sel_root),
      .sel_pos    (sel_pos),
      .sel_last   (sel_last),
      .dr_valid   (dr_valid),
      .dr_tag     (dr_tag),
      .dr_fo      (dr_fo),
      .dr_pre     (dr_pre),
      .dr_detect  (dr_detect),
      .dr_cancel  (dr_cancel),
      .dr_delay   (dr_delay),
      .dr_power   (dr_power),
      .dr_fo_valid(dr_fo_valid),
      .dr_fo_tag  (dr_fo_tag),
      .dr_fo_index(dr_fo_index),
      .dr_noise   (dr_noise),
      .dr_exp     (dr_exp),
      .dr_noise1  (dr_noise1),
      .dr_exp1    (dr_exp1),
      .dr_occ_done(dr_occ_done),
      .dr_occ_tag (dr_occ_tag)
  );

  ipr_report_writer u_report_writer (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .cfg_base     (cfg_rpt_base),
      .cfg_size_log2(cfg_rpt_size_log2),
      .cfg_cons     (cfg_rpt_cons),
      .soft_stop    (soft_stop),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_ready),
      .tok_data     (tok_data),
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
      .st_ctx_bad   (st_ctx_bad),
      .st_ctx_reason(st_ctx_reason),
      .rel_valid    (rel_valid),
      .rel_tag      (rel_tag),
      .st_prod      (st_rpt_prod),
      .st_wait      (st_rpt_wait),
      .ev_record    (ev_record),
      .ev_write_err (ev_write_err),
      .ev_drop      (ev_drop),
      .axi_idle     (writer_axi_idle)
  );

endmodule
