`include "ipr_defs.vh"

module ipr_band_extract (
    input wire clk,
    input wire rst_n,

    // ingest lanes
    input wire                    ing_valid,
    input wire [`IPR_PHASE_W-1:0] ing_phase,
    input wire [ 2*`IPR_IQ_W-1:0] ing_data,
    input wire [  `IPR_NLANE-1:0] ing_bad,
    input wire [ `IPR_TIME_W-1:0] ing_time,
    input wire [`IPR_NSTREAM-1:0] ing_slip,

    // arming and context
    input  wire                  arm_fire,
    input  wire [`IPR_TAG_W-1:0] arm_tag,
    output wire [`IPR_TAG_W-1:0] ctx_rd_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields of the signal path are read
    input  wire [ `IPR_CX_W-1:0] ctx_rd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                   bad_set,
    output reg  [`IPR_TAG_W-1:0] bad_tag,

    // decimated samples
    output reg  [              `IPR_NLANE-1:0] bx_valid,
    output reg  [`IPR_NLANE*`IPR_STREAM_W-1:0] bx_stream,
    output reg  [             4*`IPR_BX_W-1:0] bx_data,
    output reg  [  `IPR_NLANE*`IPR_KEPT_W-1:0] bx_index,
    output reg  [              `IPR_TAG_W-1:0] bx_tag,
    output wire                                bx_idle
);

  localparam TW = `IPR_TAG_W;
  localparam TIME_W = `IPR_TIME_W;
  localparam LW = 2 * `IPR_IQ_W;
  localparam NS = `IPR_NSTREAM;
  localparam KEPT_W = 17;
  localparam WIN_W = 21;
  localparam IDX_W = 21;

  // filter half-lengths and arm leads
  localparam HB_L = 33;
  localparam D3_L = 44;
  localparam HBS_L = 9;
  localparam LEAD_SHORT = 256;
  localparam LEAD_LONG = 2048;
  localparam SUPPORT_SHORT = 128;
  localparam SUPPORT_LONG = 1024;

  // branch of each filter's first input after the arm, and the index of
  // the first output it completes (negated)
  localparam D3_RHO0 = (D3_L + LEAD_LONG) % 3;
  localparam D3_FIRST = (LEAD_LONG + D3_L - D3_RHO0) / 3;
  localparam HBS_RHO0 = (HBS_L + D3_FIRST) % 2;
  localparam HBS_FIRST = (D3_FIRST + HBS_L - HBS_RHO0) / 2;
  localparam HB12_RHO0 = (HB_L + HBS_FIRST) % 2;
  localparam HB12_FIRST = (HBS_FIRST + HB_L - HB12_RHO0) / 2;
  localparam HB2_RHO0 = (HB_L + LEAD_SHORT) % 2;
  localparam HB2_FIRST = (LEAD_SHORT + HB_L - HB2_RHO0) / 2;

  localparam [IDX_W-1:0] FIRST_DEC1 = LEAD_SHORT;
  localparam [IDX_W-1:0] FIRST_DEC2 = HB2_FIRST;
  localparam [IDX_W-1:0] FIRST_DEC3 = D3_FIRST;
  localparam [IDX_W-1:0] FIRST_DEC12 = HB12_FIRST;
  localparam [WIN_W-1:0] WIN_SHORT = LEAD_SHORT + SUPPORT_SHORT - 1;
  localparam [WIN_W-1:0] WIN_LONG = LEAD_LONG + SUPPORT_LONG - 1;

  // pending arm
  reg load_reg;
  reg [TW-1:0] load_tag_reg;
  reg pend_valid_reg;
  reg [TW-1:0] pend_tag_reg;
  reg [`IPR_DEC_W-1:0] pend_mode_reg;
  reg [NS-1:0] pend_mask_reg;
  reg [`IPR_NCO_W-1:0] pend_nco_reg;
  reg [`IPR_NCO_W-1:0] pend_init_reg;
  reg [TIME_W-1:0] pend_arm_t_reg;
  reg [KEPT_W-1:0] pend_kept_reg;
  reg [KEPT_W+3:0] pend_span_reg;
  reg [WIN_W-1:0] pend_win_last_reg;

  wire [`IPR_DEC_W-1:0] hdr_mode = ctx_rd_hdr[`IPR_CX_DEC];
  wire [`IPR_NCO_W-1:0] hdr_nco = ctx_rd_hdr[`IPR_CX_NCO];
  wire hdr_long = (hdr_mode == `IPR_DEC_3) | (hdr_mode == `IPR_DEC_12);
  wire [`IPR_NCO_W-1:0] hdr_lead_phase = hdr_long ? {hdr_nco[20:0], 11'd0} : {hdr_nco[23:0], 8'd0};
  wire [  KEPT_W-1:0] hdr_kept = {{(KEPT_W - 4) {1'b0}}, ctx_rd_hdr[`IPR_CX_NREP]} <<
                                   ctx_rd_hdr[`IPR_CX_FFT_LOG2];

  wire arm_match = ing_valid & (ing_phase == 2'd0) & pend_valid_reg & (ing_time == pend_arm_t_reg);

  // occasion at the front
  reg [`IPR_DEC_W-1:0] occ_mode_reg;
  reg [NS-1:0] occ_mask_reg;
  reg [TW-1:0] occ_tag_reg;
  reg [`IPR_NCO_W-1:0] occ_nco_reg;
  reg [`IPR_NCO_W-1:0] round_phase_reg;
  reg arm_round_reg;
  reg win_open_reg;
  reg [WIN_W-1:0] elapsed_reg;
  reg bad_sent_reg;
  reg inflight_reg;

  // occasion handed to the output
  reg [TW-1:0] next_tag_reg;
  reg [NS-1:0] next_mask_reg;
  reg [KEPT_W-1:0] next_kept_reg;
  reg [`IPR_DEC_W-1:0] next_mode_reg;

  // front stage
  reg f_valid_reg;
  reg [`IPR_PHASE_W-1:0] f_pair_reg;
  reg f_arm_reg;
  reg [`IPR_DEC_W-1:0] f_mode_reg;
  reg [`IPR_NLANE-1:0] f_bad_reg;
  reg [LW-1:0] f_data_reg;

  wire [LW-1:0] mix_data;
  wire [5:0] x_side;
  wire x_valid = x_side[0];
  wire [`IPR_PHASE_W-1:0] x_pair = x_side[2:1];
  wire x_arm = x_side[3];
  wire [`IPR_DEC_W-1:0] x_mode = x_side[5:4];

  // sample delay line behind the mixer, taps after 4, 8 and 12 cycles
  wire [LW+5:0] tap4;
  wire [LW+5:0] tap8;
  wire [LW+5:0] tap12;

  // filters
  wire d3_valid;
  wire [`IPR_PHASE_W-1:0] d3_pair;
  wire d3_arm;
  wire [LW-1:0] d3_data;
  wire hbs_valid;
  wire [`IPR_PHASE_W-1:0] hbs_pair;
  wire hbs_arm;
  wire [LW-1:0] hbs_data;
  wire hb_valid;
  wire [`IPR_PHASE_W-1:0] hb_pair;
  wire hb_arm;
  wire [LW-1:0] hb_data;
  wire [LW+3:0] d3_late;

  reg hb_in_valid;
  reg [`IPR_PHASE_W-1:0] hb_in_pair;
  reg hb_in_arm;
  reg [LW-1:0] hb_in_data;
  reg [1:0] hb_rho0;

  reg y_valid;
  reg [`IPR_PHASE_W-1:0] y_pair;
  reg y_arm;
  reg [LW-1:0] y_data;

  // output stages
  reg o_valid_reg;
  reg [`IPR_PHASE_W-1:0] o_pair_reg;
  reg [LW-1:0] o_data_reg;
  reg [IDX_W-1:0] idx_reg;
  reg out_active_reg;
  reg [TW-1:0] out_tag_reg;
  reg [NS-1:0] out_mask_reg;
  reg [KEPT_W-1:0] out_kept_reg;
  reg [IDX_W-1:0] first_idx;

  wire idx_kept = ~idx_reg[IDX_W-1] & (idx_reg < {{(IDX_W - KEPT_W) {1'b0}}, out_kept_reg});
  wire emit = o_valid_reg & out_active_reg & idx_kept;
  wire [`IPR_NLANE-1:0] pair_mask = out_mask_reg[{o_pair_reg, 1'b0}+:2];
  wire [`IPR_NLANE-1:0] occ_pair_mask = occ_mask_reg[{f_pair_reg, 1'b0}+:2];
  wire damage = f_valid_reg & win_open_reg & |(f_bad_reg & occ_pair_mask);
  wire damage_mark = damage & ~bad_sent_reg;
  wire win_end = f_valid_reg & (f_pair_reg == 2'd3) & (elapsed_reg == pend_win_last_reg);

  // windows closed before a slip was seen
  wire slip_idle;
  wire slip_mark;
  wire [TW-1:0] slip_tag;
  wire [TW-1:0] slip_rd_tag;

  ipr_bx_slip u_slip (
      .clk        (clk),
      .rst_n      (rst_n),
      .ing_valid  (ing_valid),
      .ing_phase  (ing_phase),
      .ing_bad    (ing_bad),
      .ing_time   (ing_time),
      .ing_slip   (ing_slip),
      .open_valid (arm_match),
      .open_tag   (pend_tag_reg),
      .open_mask  (pend_mask_reg),
      .open_time  (pend_arm_t_reg),
      .close_valid(win_open_reg & (arm_match | win_end)),
      .close_tag  (occ_tag_reg),
      .port_busy  (arm_fire),
      .rd_tag     (slip_rd_tag),
      .rd_arm_time(ctx_rd_hdr[`IPR_CX_ARM_T]),
      .mark_valid (slip_mark),
      .mark_tag   (slip_tag),
      .mark_block (damage_mark),
      .idle       (slip_idle)
  );

  // the header read for an arm has the port, slip checks take the rest
  assign ctx_rd_tag = arm_fire ? arm_tag : slip_rd_tag;
  assign bx_idle = ~(load_reg | pend_valid_reg | win_open_reg | inflight_reg | out_active_reg |
                     ~slip_idle);

  // arm point: the context arrives one cycle after arm_fire, and the
  // round it arms reaches the lanes one cycle after that
  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg       <= 1'b0;
      pend_valid_reg <= 1'b0;
    end else begin
      load_reg <= arm_fire;
      if (load_reg) begin
        pend_valid_reg <= 1'b1;
      end else if (arm_match) begin
        pend_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    load_tag_reg <= arm_tag;
    if (load_reg) begin
      pend_tag_reg   <= load_tag_reg;
      pend_mode_reg  <= hdr_mode;
      pend_mask_reg  <= ctx_rd_hdr[`IPR_CX_SMASK];
      pend_nco_reg   <= hdr_nco;
      pend_init_reg  <= 32'd0 - hdr_lead_phase;
      pend_arm_t_reg <= ctx_rd_hdr[`IPR_CX_ARM_T];
      pend_kept_reg  <= hdr_kept;
    end
  end

  // window length in input samples, settled long before the first check
  always @(posedge clk) begin
    case (pend_mode_reg)
      `IPR_DEC_1: pend_span_reg <= {4'd0, pend_kept_reg};
      `IPR_DEC_2: pend_span_reg <= {3'd0, pend_kept_reg, 1'b0};
      `IPR_DEC_3: pend_span_reg <= {3'd0, pend_kept_reg, 1'b0} + {4'd0, pend_kept_reg};
      default:    pend_span_reg <= {1'b0, pend_kept_reg, 3'd0} + {2'd0, pend_kept_reg, 2'd0};
    endcase
    if ((pend_mode_reg == `IPR_DEC_1) | (pend_mode_reg == `IPR_DEC_2)) begin
      pend_win_last_reg <= {{(WIN_W - KEPT_W - 4) {1'b0}}, pend_span_reg} + WIN_SHORT;
    end else begin
      pend_win_last_reg <= {{(WIN_W - KEPT_W - 4) {1'b0}}, pend_span_reg} + WIN_LONG;
    end
  end

  // front occasion, oscillator phase and damage window
  always @(posedge clk) begin
    if (!rst_n) begin
      occ_mode_reg  <= `IPR_DEC_1;
      occ_mask_reg  <= {NS{1'b0}};
      occ_tag_reg   <= {TW{1'b0}};
      occ_nco_reg   <= 32'd0;
      arm_round_reg <= 1'b0;
      win_open_reg  <= 1'b0;
      elapsed_reg   <= {WIN_W{1'b0}};
      bad_sent_reg  <= 1'b0;
      inflight_reg  <= 1'b0;
      bad_set       <= 1'b0;
      bad_tag       <= {TW{1'b0}};
      f_valid_reg   <= 1'b0;
      f_arm_reg     <= 1'b0;
    end else begin
      if (ing_valid & (ing_phase == 2'd0)) begin
        arm_round_reg <= arm_match;
      end
      if (arm_match) begin
        occ_mode_reg <= pend_mode_reg;
        occ_mask_reg <= pend_mask_reg;
        occ_tag_reg  <= pend_tag_reg;
        occ_nco_reg  <= pend_nco_reg;
        inflight_reg <= 1'b1;
      end else if (y_valid & y_arm) begin
        inflight_reg <= 1'b0;
      end

      if (arm_match) begin
        win_open_reg <= 1'b1;
        elapsed_reg  <= {WIN_W{1'b0}};
      end else if (f_valid_reg & (f_pair_reg == 2'd3) & win_open_reg) begin
        if (win_end) begin
          win_open_reg <= 1'b0;
        end
        elapsed_reg <= elapsed_reg + 1'b1;
      end

      if (arm_match) begin
        bad_sent_reg <= 1'b0;
      end else if (damage) begin
        bad_sent_reg <= 1'b1;
      end
      bad_set <= damage_mark | slip_mark;
      bad_tag <= damage_mark ? occ_tag_reg : slip_tag;

      f_valid_reg <= ing_valid;
      f_arm_reg <= ing_valid & (arm_match | ((ing_phase != 2'd0) & arm_round_reg));
    end
  end

  always @(posedge clk) begin
    if (ing_valid & (ing_phase == 2'd0)) begin
      round_phase_reg <= arm_match ? pend_init_reg : round_phase_reg + occ_nco_reg;
    end
    f_pair_reg <= ing_phase;
    f_mode_reg <= arm_match ? pend_mode_reg : occ_mode_reg;
    f_bad_reg  <= ing_bad;
    f_data_reg <= ing_data;
  end

  always @(posedge clk) begin
    if (arm_match) begin
      next_tag_reg  <= pend_tag_reg;
      next_mask_reg <= pend_mask_reg;
      next_kept_reg <= pend_kept_reg;
      next_mode_reg <= pend_mode_reg;
    end
  end

  // mixer, five cycles
  ipr_bx_mixer u_mixer (
      .clk        (clk),
      .phase_index(round_phase_reg[31:20]),
      .in_data    (f_data_reg),
      .out_data   (mix_data)
  );

  ipr_bx_delay #(
      .WIDTH(6),
      .DEPTH(5)
  ) u_mix_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({f_mode_reg, f_arm_reg, f_pair_reg, f_valid_reg}),
      .out_data(x_side)
  );

  ipr_bx_delay #(
      .WIDTH(LW + 6),
      .DEPTH(4)
  ) u_tap4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({mix_data, x_side}),
      .out_data(tap4)
  );

  ipr_bx_delay #(
      .WIDTH(LW + 6),
      .DEPTH(4)
  ) u_tap8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (tap4),
      .out_data(tap8)
  );

  ipr_bx_delay #(
      .WIDTH(LW + 6),
      .DEPTH(4)
  ) u_tap12 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (tap8),
      .out_data(tap12)
  );

  // decimation by 3, alone or as the first stage of 12
  ipr_bx_fir #(
      .FILTER(1),
      .DECIM (3),
      .NACC  (30)
  ) u_d3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .rho0     (D3_RHO0[1:0]),
      .in_valid (x_valid & ((x_mode == `IPR_DEC_3) | (x_mode == `IPR_DEC_12))),
      .in_pair  (x_pair),
      .in_arm   (x_arm),
      .in_data  (mix_data),
      .out_valid(d3_valid),
      .out_pair (d3_pair),
      .out_arm  (d3_arm),
      .out_data (d3_data)
  );

  ipr_bx_fir #(
      .FILTER(2),
      .DECIM (2),
      .NACC  (10)
  ) u_hbs (
      .clk      (clk),
      .rst_n    (rst_n),
      .rho0     (HBS_RHO0[1:0]),
      .in_valid (d3_valid & (tap4[5:4] == `IPR_DEC_12)),
      .in_pair  (d3_pair),
      .in_arm   (d3_arm),
      .in_data  (d3_data),
      .out_valid(hbs_valid),
      .out_pair (hbs_pair),
      .out_arm  (hbs_arm),
      .out_data (hbs_data)
  );

  // the half-band takes the mixer directly in decimation 2, delayed to the
  // same latency as in decimation 12 so that occasions never overlap in it
  always @(*) begin
    if (tap8[5:4] == `IPR_DEC_2) begin
      hb_in_valid = tap8[0];
      hb_in_pair  = tap8[2:1];
      hb_in_arm   = tap8[3];
      hb_in_data  = tap8[LW+5:6];
      hb_rho0     = HB2_RHO0[1:0];
    end else begin
      hb_in_valid = hbs_valid & (tap8[5:4] == `IPR_DEC_12);
      hb_in_pair  = hbs_pair;
      hb_in_arm   = hbs_arm;
      hb_in_data  = hbs_data;
      hb_rho0     = HB12_RHO0[1:0];
    end
  end

  ipr_bx_fir #(
      .FILTER(0),
      .DECIM (2),
      .NACC  (34)
  ) u_hb (
      .clk      (clk),
      .rst_n    (rst_n),
      .rho0     (hb_rho0),
      .in_valid (hb_in_valid),
      .in_pair  (hb_in_pair),
      .in_arm   (hb_in_arm),
      .in_data  (hb_in_data),
      .out_valid(hb_valid),
      .out_pair (hb_pair),
      .out_arm  (hb_arm),
      .out_data (hb_data)
  );

  ipr_bx_delay #(
      .WIDTH(LW + 4),
      .DEPTH(8)
  ) u_d3_late (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({d3_data, d3_arm, d3_pair, d3_valid}),
      .out_data(d3_late)
  );

  // every mode leaves twelve cycles after the mixer
  always @(*) begin
    case (tap12[5:4])
      `IPR_DEC_1: begin
        y_valid = tap12[0];
        y_pair  = tap12[2:1];
        y_arm   = tap12[3];
        y_data  = tap12[LW+5:6];
      end
      `IPR_DEC_3: begin
        y_valid = d3_late[0];
        y_pair  = d3_late[2:1];
        y_arm   = d3_late[3];
        y_data  = d3_late[LW+3:4];
      end
      default: begin
        y_valid = hb_valid;
        y_pair  = hb_pair;
        y_arm   = hb_arm;
        y_data  = hb_data;
      end
    endcase
  end

  always @(*) begin
    case (next_mode_reg)
      `IPR_DEC_1: first_idx = {IDX_W{1'b0}} - FIRST_DEC1;
      `IPR_DEC_2: first_idx = {IDX_W{1'b0}} - FIRST_DEC2;
      `IPR_DEC_3: first_idx = {IDX_W{1'b0}} - FIRST_DEC3;
      default:    first_idx = {IDX_W{1'b0}} - FIRST_DEC12;
    endcase
  end

  // kept-sample index and output occasion
  always @(posedge clk) begin
    if (!rst_n) begin
      o_valid_reg    <= 1'b0;
      out_active_reg <= 1'b0;
      idx_reg        <= {IDX_W{1'b0}};
      bx_valid       <= 2'b00;
    end else begin
      o_valid_reg <= y_valid;
      if (y_valid & (y_pair == 2'd0)) begin
        idx_reg <= y_arm ? first_idx : idx_reg + 1'b1;
      end
      if (y_valid & y_arm & (y_pair == 2'd0)) begin
        out_active_reg <= 1'b1;
      end else if (emit & (o_pair_reg == 2'd3) &
                         (idx_reg == {{(IDX_W - KEPT_W) {1'b0}}, out_kept_reg} - 1'b1)) begin
        out_active_reg <= 1'b0;
      end
      bx_valid <= {2{emit}} & pair_mask;
    end
  end

  always @(posedge clk) begin
    o_pair_reg <= y_pair;
    o_data_reg <= y_data;
    if (y_valid & y_arm & (y_pair == 2'd0)) begin
      out_tag_reg  <= next_tag_reg;
      out_mask_reg <= next_mask_reg;
      out_kept_reg <= next_kept_reg;
    end
    bx_stream <= {o_pair_reg, 1'b1, o_pair_reg, 1'b0};
    bx_data   <= o_data_reg;
    bx_index  <= {2{idx_reg[19:0]}};
    bx_tag    <= out_tag_reg;
  end

endmodule
