`include "ipr_defs.vh"

module ipr_csr (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [     `IPR_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [  `IPR_AXI_PROT_W-1:0] s_axil_awprot,
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [     `IPR_AXIL_DW-1:0] s_axil_wdata,
    input  wire [   `IPR_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    output wire [  `IPR_AXI_RESP_W-1:0] s_axil_bresp,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    input  wire [     `IPR_AXIL_AW-1:0] s_axil_araddr,
    input  wire [  `IPR_AXI_PROT_W-1:0] s_axil_arprot,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    output wire [     `IPR_AXIL_DW-1:0] s_axil_rdata,
    output wire [  `IPR_AXI_RESP_W-1:0] s_axil_rresp,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire                         irq,
    output wire                         core_rst_n,
    output wire                         soft_stop,
    input  wire                         axi_idle,
    input  wire                         commit_idle,
    input  wire                         tm_strobe,
    output wire                         cfg_enable,
    output wire [      `IPR_AXI_AW-1:0] cfg_desc_base,
    output wire [ `IPR_RING_LOG2_W-1:0] cfg_desc_size_log2,
    output wire [`IPR_RING_INDEX_W-1:0] cfg_desc_prod,
    output wire                         cfg_qreset,
    output wire [      `IPR_AXI_AW-1:0] cfg_rpt_base,
    output wire [ `IPR_RING_LOG2_W-1:0] cfg_rpt_size_log2,
    output wire [`IPR_RING_INDEX_W-1:0] cfg_rpt_cons,
    output wire [        `IPR_SH_W-1:0] shadow_act,
    input  wire [`IPR_RING_INDEX_W-1:0] st_desc_cons,
    input  wire                         st_desc_halt,
    input  wire [`IPR_RING_INDEX_W-1:0] st_rpt_prod,
    input  wire                         st_rpt_wait,
    input  wire                         st_locked,
    input  wire                         ev_record,
    input  wire                         ev_desc_err,
    input  wire                         ev_write_err,
    input  wire [     `IPR_NSTREAM-1:0] ev_stream_err,
    input  wire [     `IPR_NSTREAM-1:0] ev_slip,
    input  wire                         ev_drop,
    input  wire                         ev_accept,
    input  wire                         ev_reject,
    input  wire                         ev_timejump,
    input  wire                         ev_strobe_err
);

  localparam DW = `IPR_AXIL_DW;
  localparam WA = `IPR_AXIL_AW - 2;
  localparam NS = `IPR_NSTREAM;
  localparam NINT = `IPR_INT_W;
  localparam [`IPR_AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam [`IPR_AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  // word addresses
  localparam [WA-1:0] A_ID = 10'h000;
  localparam [WA-1:0] A_CTRL = 10'h001;
  localparam [WA-1:0] A_STATUS = 10'h002;
  localparam [WA-1:0] A_INT_STATUS = 10'h003;
  localparam [WA-1:0] A_INT_ENABLE = 10'h004;
  localparam [WA-1:0] A_DESC_BASE_LO = 10'h008;
  localparam [WA-1:0] A_DESC_BASE_HI = 10'h009;
  localparam [WA-1:0] A_DESC_SIZE = 10'h00A;
  localparam [WA-1:0] A_DESC_PROD = 10'h00B;
  localparam [WA-1:0] A_DESC_CONS = 10'h00C;
  localparam [WA-1:0] A_RPT_BASE_LO = 10'h010;
  localparam [WA-1:0] A_RPT_BASE_HI = 10'h011;
  localparam [WA-1:0] A_RPT_SIZE = 10'h012;
  localparam [WA-1:0] A_RPT_PROD = 10'h013;
  localparam [WA-1:0] A_RPT_CONS = 10'h014;
  localparam [WA-1:0] A_ALPHA = 10'h018;
  localparam [WA-1:0] A_BETA = 10'h019;
  localparam [WA-1:0] A_LIM_SHORT = 10'h01A;
  localparam [WA-1:0] A_LIM_LONG = 10'h01B;
  localparam [WA-1:0] A_TOFFSET = 10'h01C;
  localparam [WA-1:0] A_FABRIC = 10'h01D;
  localparam [WA-1:0] A_GAMMA = 10'h01E;
  localparam [WA-1:0] A_ACT_ALPHA = 10'h020;
  localparam [WA-1:0] A_ACT_BETA = 10'h021;
  localparam [WA-1:0] A_ACT_LIM_SHORT = 10'h022;
  localparam [WA-1:0] A_ACT_LIM_LONG = 10'h023;
  localparam [WA-1:0] A_ACT_TOFFSET = 10'h024;
  localparam [WA-1:0] A_ACT_FABRIC = 10'h025;
  localparam [WA-1:0] A_ACT_GAMMA = 10'h026;
  localparam [WA-1:0] A_CNT_BASE = 10'h028;
  localparam [WA-1:0] A_CNT_STREAM = 10'h030;

  // counter numbers, in address order from 0x0A0
  localparam NCNT = 8 + NS;
  localparam C_ACCEPT = 0;
  localparam C_REJECT = 1;
  localparam C_RECORD = 2;
  localparam C_DROP = 3;
  localparam C_WRITE_ERR = 4;
  localparam C_SLIP = 5;
  localparam C_TIMEJUMP = 6;
  localparam C_STROBE_ERR = 7;

  // reset values
  localparam [`IPR_AXIL_DW-1:0] ID_VALUE = 32'h4950_5211;
  localparam [`IPR_FACTOR_W-1:0] RST_ALPHA = 16'h0300;
  localparam [`IPR_FACTOR_W-1:0] RST_BETA = 16'h0A00;
  localparam [`IPR_LIMIT_W-1:0] RST_LIM_SHORT = 20'd24576;
  localparam [`IPR_LIMIT_W-1:0] RST_LIM_LONG = 20'd73728;
  localparam [`IPR_TOFFSET_W-1:0] RST_TOFFSET = 18'd0;
  localparam [`IPR_FABRIC_W-1:0] RST_FABRIC = 16'd4096;
  localparam [`IPR_GAMMA_W-1:0] RST_GAMMA = 24'h006400;

  // ctrl and status bits
  localparam B_ENABLE = 0;
  localparam B_SOFT_RESET = 1;
  localparam B_COMMIT = 2;
  localparam B_QRESET = 3;

  integer i;

  // write channel holding
  reg aw_held_reg;
  reg [WA-1:0] aw_addr_reg;
  reg w_held_reg;
  reg [DW-1:0] w_data_reg;
  reg [DW/8-1:0] w_strb_reg;
  reg bvalid_reg;
  reg [`IPR_AXI_RESP_W-1:0] bresp_reg;

  // read channel
  reg rd_pend_reg;
  reg [WA-1:0] rd_addr_reg;
  reg rvalid_reg;
  reg [DW-1:0] rdata_reg;
  reg [`IPR_AXI_RESP_W-1:0] rresp_reg;

  // registers
  reg enable_reg;
  reg soft_reset_reg;
  reg core_hold_reg;
  reg idle_reg;
  reg qreset_reg;
  reg pend_ab_reg;
  reg pend_rest_reg;
  reg [NINT-1:0] int_status_reg;
  reg [NINT-1:0] int_enable_reg;
  reg irq_reg;
  reg [31:10] desc_base_lo_reg;
  reg [7:0] desc_base_hi_reg;
  reg [`IPR_RING_LOG2_W-1:0] desc_size_reg;
  reg [`IPR_RING_INDEX_W-1:0] desc_prod_reg;
  reg [31:10] rpt_base_lo_reg;
  reg [7:0] rpt_base_hi_reg;
  reg [`IPR_RING_LOG2_W-1:0] rpt_size_reg;
  reg [`IPR_RING_INDEX_W-1:0] rpt_cons_reg;
  reg [`IPR_SH_W-1:0] stage_reg;
  reg [`IPR_SH_W-1:0] act_reg;
  reg [`IPR_AXIL_DW-1:0] cnt_reg[0:NCNT-1];
  reg [3:0] slip_count_reg;

  // write decode
  wire wr_fire = aw_held_reg && w_held_reg && !bvalid_reg;
  wire [DW-1:0] wmask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  wire [DW-1:0] wbits = w_data_reg & wmask;

  reg wr_ok;
  always @(*) begin
    case (aw_addr_reg)
      A_CTRL, A_INT_STATUS, A_INT_ENABLE, A_DESC_BASE_LO, A_DESC_BASE_HI, A_DESC_SIZE,
      A_DESC_PROD, A_RPT_BASE_LO, A_RPT_BASE_HI, A_RPT_SIZE, A_RPT_CONS, A_ALPHA,
      A_BETA, A_LIM_SHORT, A_LIM_LONG, A_TOFFSET, A_FABRIC, A_GAMMA:
      wr_ok = 1'b1;
      default: wr_ok = 1'b0;
    endcase
  end

  wire wr_en = wr_fire && wr_ok;
  wire wr_ctrl = wr_en && (aw_addr_reg == A_CTRL);

  // byte merge against the current value of the addressed register
  reg [DW-1:0] wr_old;
  always @(*) begin
    case (aw_addr_reg)
      A_CTRL: wr_old = {30'd0, soft_reset_reg, enable_reg};
      A_INT_ENABLE: wr_old = {{(DW - NINT) {1'b0}}, int_enable_reg};
      A_DESC_BASE_LO: wr_old = {desc_base_lo_reg, 10'd0};
      A_DESC_BASE_HI: wr_old = {24'd0, desc_base_hi_reg};
      A_DESC_SIZE: wr_old = {28'd0, desc_size_reg};
      A_DESC_PROD: wr_old = {16'd0, desc_prod_reg};
      A_RPT_BASE_LO: wr_old = {rpt_base_lo_reg, 10'd0};
      A_RPT_BASE_HI: wr_old = {24'd0, rpt_base_hi_reg};
      A_RPT_SIZE: wr_old = {28'd0, rpt_size_reg};
      A_RPT_CONS: wr_old = {16'd0, rpt_cons_reg};
      A_ALPHA: wr_old = {16'd0, stage_reg[`IPR_SH_ALPHA]};
      A_BETA: wr_old = {16'd0, stage_reg[`IPR_SH_BETA]};
      A_LIM_SHORT: wr_old = {12'd0, stage_reg[`IPR_SH_LIM_SHORT]};
      A_LIM_LONG: wr_old = {12'd0, stage_reg[`IPR_SH_LIM_LONG]};
      A_TOFFSET: wr_old = {14'd0, stage_reg[`IPR_SH_TOFFSET]};
      A_FABRIC: wr_old = {16'd0, stage_reg[`IPR_SH_FABRIC]};
      A_GAMMA: wr_old = {8'd0, stage_reg[`IPR_SH_GAMMA]};
      default: wr_old = {DW{1'b0}};
    endcase
  end

  wire [DW-1:0] wr_merged = (wr_old & ~wmask) | wbits;
  wire commit_write = wr_ctrl && wbits[B_COMMIT];

  // axi-lite handshakes, readies held low during reset
  assign s_axil_awready = rst_n && !aw_held_reg;
  assign s_axil_wready  = rst_n && !w_held_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = rst_n && !rd_pend_reg && !rvalid_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
      aw_addr_reg <= {WA{1'b0}};
      w_data_reg  <= {DW{1'b0}};
      w_strb_reg  <= {(DW / 8) {1'b0}};
    end else begin
      if (s_axil_awvalid && !aw_held_reg) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr[`IPR_AXIL_AW-1:2];
      end
      if (s_axil_wvalid && !w_held_reg) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (wr_fire) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= wr_ok ? RESP_OKAY : RESP_SLVERR;
      end
      if (bvalid_reg && s_axil_bready) begin
        bvalid_reg  <= 1'b0;
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
      end
    end
  end

  // read path, address registered then decoded
  reg [DW-1:0] rd_value;
  reg rd_ok;
  always @(*) begin
    rd_value = {DW{1'b0}};
    rd_ok = 1'b1;
    case (rd_addr_reg)
      A_ID: rd_value = ID_VALUE;
      A_CTRL: rd_value = {28'd0, 1'b0, pend_ab_reg | pend_rest_reg, soft_reset_reg, enable_reg};
      A_STATUS:
      rd_value = {
        26'd0,
        pend_rest_reg && !pend_ab_reg,
        st_rpt_wait,
        pend_ab_reg | pend_rest_reg,
        st_locked,
        st_desc_halt,
        idle_reg
      };
      A_INT_STATUS: rd_value = {{(DW - NINT) {1'b0}}, int_status_reg};
      A_INT_ENABLE: rd_value = {{(DW - NINT) {1'b0}}, int_enable_reg};
      A_DESC_BASE_LO: rd_value = {desc_base_lo_reg, 10'd0};
      A_DESC_BASE_HI: rd_value = {24'd0, desc_base_hi_reg};
      A_DESC_SIZE: rd_value = {28'd0, desc_size_reg};
      A_DESC_PROD: rd_value = {16'd0, desc_prod_reg};
      A_DESC_CONS: rd_value = {16'd0, st_desc_cons};
      A_RPT_BASE_LO: rd_value = {rpt_base_lo_reg, 10'd0};
      A_RPT_BASE_HI: rd_value = {24'd0, rpt_base_hi_reg};
      A_RPT_SIZE: rd_value = {28'd0, rpt_size_reg};
      A_RPT_PROD: rd_value = {16'd0, st_rpt_prod};
      A_RPT_CONS: rd_value = {16'd0, rpt_cons_reg};
      A_ALPHA: rd_value = {16'd0, stage_reg[`IPR_SH_ALPHA]};
      A_BETA: rd_value = {16'd0, stage_reg[`IPR_SH_BETA]};
      A_LIM_SHORT: rd_value = {12'd0, stage_reg[`IPR_SH_LIM_SHORT]};
      A_LIM_LONG: rd_value = {12'd0, stage_reg[`IPR_SH_LIM_LONG]};
      A_TOFFSET: rd_value = {14'd0, stage_reg[`IPR_SH_TOFFSET]};
      A_FABRIC: rd_value = {16'd0, stage_reg[`IPR_SH_FABRIC]};
      A_GAMMA: rd_value = {8'd0, stage_reg[`IPR_SH_GAMMA]};
      A_ACT_ALPHA: rd_value = {16'd0, act_reg[`IPR_SH_ALPHA]};
      A_ACT_BETA: rd_value = {16'd0, act_reg[`IPR_SH_BETA]};
      A_ACT_LIM_SHORT: rd_value = {12'd0, act_reg[`IPR_SH_LIM_SHORT]};
      A_ACT_LIM_LONG: rd_value = {12'd0, act_reg[`IPR_SH_LIM_LONG]};
      A_ACT_TOFFSET: rd_value = {14'd0, act_reg[`IPR_SH_TOFFSET]};
      A_ACT_FABRIC: rd_value = {16'd0, act_reg[`IPR_SH_FABRIC]};
      A_ACT_GAMMA: rd_value = {8'd0, act_reg[`IPR_SH_GAMMA]};
      default: begin
        if (rd_addr_reg[WA-1:4] == A_CNT_BASE[WA-1:4] && rd_addr_reg[3]) begin
          rd_value = cnt_reg[{1'b0, rd_addr_reg[2:0]}];
        end else if (rd_addr_reg[WA-1:4] == A_CNT_STREAM[WA-1:4] && !rd_addr_reg[3]) begin
          rd_value = cnt_reg[{1'b1, rd_addr_reg[2:0]}];
        end else begin
          rd_ok = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pend_reg <= 1'b0;
      rd_addr_reg <= {WA{1'b0}};
      rvalid_reg  <= 1'b0;
      rdata_reg   <= {DW{1'b0}};
      rresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        rd_pend_reg <= 1'b1;
        rd_addr_reg <= s_axil_araddr[`IPR_AXIL_AW-1:2];
      end
      if (rd_pend_reg) begin
        rd_pend_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        rdata_reg   <= rd_value;
        rresp_reg   <= rd_ok ? RESP_OKAY : RESP_SLVERR;
      end
      if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // control, soft reset and queue reset
  wire soft_clear = wr_ctrl && !wr_merged[B_SOFT_RESET];
  wire enter_reset = soft_reset_reg && !core_hold_reg && axi_idle && !soft_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      soft_reset_reg <= 1'b0;
      core_hold_reg <= 1'b0;
      idle_reg <= 1'b0;
      qreset_reg <= 1'b0;
    end else begin
      qreset_reg <= wr_ctrl && wbits[B_QRESET];
      if (wr_ctrl) begin
        enable_reg <= wr_merged[B_ENABLE];
        soft_reset_reg <= wr_merged[B_SOFT_RESET];
      end
      if (soft_clear) begin
        core_hold_reg <= 1'b0;
        idle_reg <= 1'b0;
      end else if (enter_reset) begin
        core_hold_reg <= 1'b1;
        idle_reg <= 1'b1;
      end
    end
  end

  assign core_rst_n = rst_n && !core_hold_reg;
  assign soft_stop  = soft_reset_reg;
  assign cfg_enable = enable_reg;
  assign cfg_qreset = qreset_reg;

  // ring registers
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_base_lo_reg <= 22'd0;
      desc_base_hi_reg <= 8'd0;
      desc_size_reg <= 4'd0;
      desc_prod_reg <= 16'd0;
      rpt_base_lo_reg <= 22'd0;
      rpt_base_hi_reg <= 8'd0;
      rpt_size_reg <= 4'd0;
      rpt_cons_reg <= 16'd0;
      int_enable_reg <= {NINT{1'b0}};
    end else begin
      if (wr_en) begin
        case (aw_addr_reg)
          A_DESC_BASE_LO: desc_base_lo_reg <= wr_merged[31:10];
          A_DESC_BASE_HI: desc_base_hi_reg <= wr_merged[7:0];
          A_DESC_SIZE: desc_size_reg <= wr_merged[3:0];
          A_DESC_PROD: desc_prod_reg <= wr_merged[15:0];
          A_RPT_BASE_LO: rpt_base_lo_reg <= wr_merged[31:10];
          A_RPT_BASE_HI: rpt_base_hi_reg <= wr_merged[7:0];
          A_RPT_SIZE: rpt_size_reg <= wr_merged[3:0];
          A_RPT_CONS: rpt_cons_reg <= wr_merged[15:0];
          A_INT_ENABLE: int_enable_reg <= wr_merged[NINT-1:0];
          default: ;
        endcase
      end

      // both indices restart from zero with the core
      if (enter_reset) begin
        desc_prod_reg <= 16'd0;
        rpt_cons_reg  <= 16'd0;
      end
    end
  end

  assign cfg_desc_base = {desc_base_hi_reg, desc_base_lo_reg, 10'd0};
  assign cfg_desc_size_log2 = desc_size_reg;
  assign cfg_desc_prod = desc_prod_reg;
  assign cfg_rpt_base = {rpt_base_hi_reg, rpt_base_lo_reg, 10'd0};
  assign cfg_rpt_size_log2 = rpt_size_reg;
  assign cfg_rpt_cons = rpt_cons_reg;

  // staged set and commit
  wire [`IPR_SH_W-1:0] stage_reset = {
    RST_FABRIC, RST_TOFFSET, RST_LIM_LONG, RST_LIM_SHORT, RST_GAMMA, RST_BETA, RST_ALPHA
  };
  wire apply_ab = tm_strobe && pend_ab_reg;
  wire apply_rest = tm_strobe && pend_rest_reg && commit_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= stage_reset;
      act_reg <= stage_reset;
      pend_ab_reg <= 1'b0;
      pend_rest_reg <= 1'b0;
    end else begin
      if (wr_en) begin
        case (aw_addr_reg)
          A_ALPHA: stage_reg[`IPR_SH_ALPHA] <= wr_merged[15:0];
          A_BETA: stage_reg[`IPR_SH_BETA] <= wr_merged[15:0];
          A_LIM_SHORT: stage_reg[`IPR_SH_LIM_SHORT] <= wr_merged[19:0];
          A_LIM_LONG: stage_reg[`IPR_SH_LIM_LONG] <= wr_merged[19:0];
          A_TOFFSET: stage_reg[`IPR_SH_TOFFSET] <= wr_merged[17:0];
          A_FABRIC: stage_reg[`IPR_SH_FABRIC] <= wr_merged[15:0];
          A_GAMMA: stage_reg[`IPR_SH_GAMMA] <= wr_merged[23:0];
          default: ;
        endcase
      end

      if (apply_ab) begin
        act_reg[`IPR_SH_ALPHA] <= stage_reg[`IPR_SH_ALPHA];
        act_reg[`IPR_SH_BETA]  <= stage_reg[`IPR_SH_BETA];
        act_reg[`IPR_SH_GAMMA] <= stage_reg[`IPR_SH_GAMMA];
      end
      if (apply_rest) begin
        act_reg[`IPR_SH_LIM_SHORT] <= stage_reg[`IPR_SH_LIM_SHORT];
        act_reg[`IPR_SH_LIM_LONG]  <= stage_reg[`IPR_SH_LIM_LONG];
        act_reg[`IPR_SH_TOFFSET]   <= stage_reg[`IPR_SH_TOFFSET];
        act_reg[`IPR_SH_FABRIC]    <= stage_reg[`IPR_SH_FABRIC];
      end

      // a commit written with a strobe waits for the next strobe
      if (commit_write) begin
        pend_ab_reg   <= 1'b1;
        pend_rest_reg <= 1'b1;
      end else begin
        if (apply_ab) begin
          pend_ab_reg <= 1'b0;
        end
        if (apply_rest) begin
          pend_rest_reg <= 1'b0;
        end
      end
    end
  end

  assign shadow_act = act_reg;

  // interrupts
  wire [NINT-1:0] int_events;
  assign int_events[`IPR_INT_RECORD] = ev_record;
  assign int_events[`IPR_INT_DESC_ERR] = ev_desc_err;
  assign int_events[`IPR_INT_WRITE_ERR] = ev_write_err;
  assign int_events[`IPR_INT_STREAM_ERR] = |ev_stream_err;
  assign int_events[`IPR_INT_SLIP] = |ev_slip;
  assign int_events[`IPR_INT_DROP] = ev_drop;
  assign int_events[`IPR_INT_REJECT] = ev_reject;
  assign int_events[`IPR_INT_TIMEJUMP] = ev_timejump;

  wire [NINT-1:0] int_clear = (wr_en && aw_addr_reg == A_INT_STATUS) ? wbits[NINT-1:0] : {NINT{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {NINT{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_events;
      irq_reg <= |(int_status_reg & int_enable_reg);
    end
  end

  assign irq = irq_reg;

  // counters, slips counted a cycle late from their registered sum
  reg [3:0] slip_count;
  always @(*) begin
    slip_count = 4'd0;
    for (i = 0; i < NS; i = i + 1) begin
      slip_count = slip_count + {3'd0, ev_slip[i]};
    end
  end

  reg [NCNT-1:0] cnt_inc;
  always @(*) begin
    cnt_inc = {NCNT{1'b0}};
    cnt_inc[C_ACCEPT] = ev_accept;
    cnt_inc[C_REJECT] = ev_reject;
    cnt_inc[C_RECORD] = ev_record;
    cnt_inc[C_DROP] = ev_drop;
    cnt_inc[C_WRITE_ERR] = ev_write_err;
    cnt_inc[C_TIMEJUMP] = ev_timejump;
    cnt_inc[C_STROBE_ERR] = ev_strobe_err;
    cnt_inc[8+:NS] = ev_stream_err;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slip_count_reg <= 4'd0;
      for (i = 0; i < NCNT; i = i + 1) begin
        cnt_reg[i] <= 32'd0;
      end
    end else begin
      slip_count_reg <= slip_count;
      for (i = 0; i < NCNT; i = i + 1) begin
        if (i == C_SLIP) begin
          cnt_reg[i] <= cnt_reg[i] + {28'd0, slip_count_reg};
        end else if (cnt_inc[i]) begin
          cnt_reg[i] <= cnt_reg[i] + 32'd1;
        end
      end
    end
  end

  // protection and byte offset bits are not used
  wire unused_ok = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
