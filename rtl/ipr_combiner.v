`include "ipr_defs.vh"

module ipr_combiner #(
    parameter TW = `IPR_TAG_W,
    parameter DW = `IPR_FFT_OUT_W,
    parameter PW = `IPR_PROF_W,
    parameter AW = 11
) (
    input wire clk,
    input wire rst_n,

    // inverse transform output
    input wire                        ix_valid,
    input wire [            8*DW-1:0] ix_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // lane 0 gives the column, the other lanes follow from it
    input wire [    4*`IPR_BIN_W-1:0] ix_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        ix_first,
    input wire                        ix_last,
    input wire [ `IPR_FFT_LOG2_W-1:0] ix_log2n,
    input wire [      `IPR_EXP_W-1:0] ix_exp,
    input wire [              TW-1:0] ix_tag,
    input wire [       `IPR_FO_W-1:0] ix_fo,
    input wire [`IPR_ROOT_SLOT_W-1:0] ix_root,
    input wire [  `IPR_PB_SLOT_W-1:0] ix_slot,
    input wire                        ix_first_stream,
    input wire                        ix_last_stream,
    input wire                        ix_pf_last,
    input wire                        ix_pass,

    // running sums
    output wire            acc_rd_en,
    output wire [  AW-1:0] acc_rd_addr,
    input  wire [4*PW-1:0] acc_rd_data,
    output reg             acc_wr_en,
    output reg  [  AW-1:0] acc_wr_addr,
    output reg  [4*PW-1:0] acc_wr_data,

    // final profiles
    output reg                       fin_wr_en,
    output reg [             AW-1:0] fin_wr_addr,
    output reg [`IPR_FFT_LOG2_W-1:0] fin_wr_log2n,
    output reg [           4*PW-1:0] fin_wr_data,

    // profile announcements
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
    output wire                        pf_pass
);

  localparam EW = `IPR_EXP_W;
  localparam XW = EW + 2;
  localparam SW = 6;
  localparam NSLOT = 32;
  localparam PF_W = TW + 3 + 6 + 12 + 4 + EW + 48 + 1;

  integer                q;

  // exponent bookkeeping at the first beat of a job
  reg     [NSLOT*XW-1:0] slot_exp_reg;
  reg     [      XW-1:0] job_dacc_reg;
  reg     [      XW-1:0] job_dp_reg;
  reg     [      XW-1:0] job_e_reg;

  wire    [      XW-1:0] beat_exp2 = {{2{ix_exp[EW-1]}}, ix_exp} << 1;
  wire    [      XW-1:0] term_exp = beat_exp2 + 10'sd6;
  wire    [      XW-1:0] old_exp = slot_exp_reg[ix_slot*XW+:XW];
  wire                   term_wins = ix_first_stream || ($signed(term_exp) > $signed(old_exp));
  wire    [      XW-1:0] new_exp = term_wins ? term_exp : old_exp;
  wire    [      XW-1:0] dacc = ix_first_stream ? {XW{1'b0}} : new_exp - old_exp;
  wire    [      XW-1:0] dp = new_exp - beat_exp2;
  wire    [      XW-1:0] beat_dacc = ix_first ? dacc : job_dacc_reg;
  wire    [      XW-1:0] beat_dp = ix_first ? dp : job_dp_reg;
  wire    [      XW-1:0] beat_e = ix_first ? new_exp : job_e_reg;

  always @(posedge clk) begin
    if (ix_valid && ix_first) begin
      slot_exp_reg[ix_slot*XW+:XW] <= new_exp;
      job_dacc_reg <= dacc;
      job_dp_reg   <= dp;
      job_e_reg    <= new_exp;
    end
  end

  // shifts of 63 and more leave zero, as does any shift past 37
  function [SW-1:0] clamp_shift;
    input [XW-1:0] value;
    begin
      clamp_shift = (value[XW-1:SW] != {(XW - SW) {1'b0}}) ? {SW{1'b1}} : value[SW-1:0];
    end
  endfunction

  // c1: word address
  wire [AW-1:0] quarter_mask = ({{(AW - 1) {1'b0}}, 1'b1} << (ix_log2n - 4'd2)) - 1'b1;
  wire [AW-1:0] slot_base = {{(AW - 5) {1'b0}}, ix_slot} << (ix_log2n - 4'd2);

  localparam C_DACC = 0;
  localparam C_DP = C_DACC + SW;
  localparam C_FIRST = C_DP + SW;
  localparam C_FINAL = C_FIRST + 1;
  localparam C_LAST = C_FINAL + 1;
  localparam C_ADDR = C_LAST + 1;
  localparam C_E = C_ADDR + AW;
  localparam C_BASE = C_E + XW;
  localparam C_LOG2N = C_BASE + AW;
  localparam C_TAG = C_LOG2N + 4;
  localparam C_FO = C_TAG + TW;
  localparam C_ROOT = C_FO + 3;
  localparam C_PF_LAST = C_ROOT + 6;
  localparam C_JOB_FIRST = C_PF_LAST + 1;
  localparam C_SUM_ADDR = C_JOB_FIRST + 1;
  localparam C_PASS = C_SUM_ADDR + AW;
  localparam C_W = C_PASS + 1;

  // Running sums are kept in beat order, so that every pass reads and writes
  // them in ascending runs of rows of two words.
  reg  [AW-1:0] beat_reg;
  wire [AW-1:0] beat = ix_first ? {AW{1'b0}} : beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {AW{1'b0}};
    end else if (ix_valid) begin
      beat_reg <= beat + 1'b1;
    end
  end

  wire [C_W-1:0] c0 = {
    ix_pass,
    slot_base + beat,
    ix_first,
    ix_pf_last,
    ix_root,
    ix_fo,
    ix_tag,
    ix_log2n,
    slot_base,
    beat_e,
    slot_base + (ix_index[AW-1:0] & quarter_mask),
    ix_last,
    ix_last_stream,
    ix_first_stream,
    clamp_shift(beat_dp),
    clamp_shift(beat_dacc)
  };

  // running sums are read from c0, two clocks ahead of their use in c2
  assign acc_rd_en   = ix_valid && !ix_first_stream;
  assign acc_rd_addr = c0[C_SUM_ADDR+:AW];

  reg c1_valid_reg;
  reg [C_W-1:0] c1_reg;
  reg [8*DW-1:0] c1_data_reg;
  reg c2_valid_reg;
  reg [C_W-1:0] c2_reg;
  reg [8*2*DW-1:0] c2_square_reg;
  reg c3_valid_reg;
  reg [C_W-1:0] c3_reg;
  reg [4*(DW+1)-1:0] c3_power_low_reg;
  reg [8*DW-1:0] c3_square_high_reg;
  reg [4*PW-1:0] c3_acc_reg;
  reg c4_valid_reg;
  reg [C_W-1:0] c4_reg;
  reg [4*37-1:0] c4_power_reg;
  reg [4*33-1:0] c4_acc_reg;
  reg c5_valid_reg;
  reg [C_W-1:0] c5_reg;
  reg [4*36-1:0] c5_power_reg;
  reg [4*32-1:0] c5_acc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
      c3_valid_reg <= 1'b0;
      c4_valid_reg <= 1'b0;
      c5_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= ix_valid;
      c2_valid_reg <= c1_valid_reg;
      c3_valid_reg <= c2_valid_reg;
      c4_valid_reg <= c3_valid_reg;
      c5_valid_reg <= c4_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_reg      <= c0;
    c1_data_reg <= ix_data;
    c2_reg      <= c1_reg;
    c3_reg      <= c2_reg;
    c4_reg      <= c3_reg;
    c5_reg      <= c4_reg;
  end

  // c2: squares
  always @(posedge clk) begin
    for (q = 0; q < 8; q = q + 1) begin
      c2_square_reg[q*2*DW+:2*DW] <= $signed(c1_data_reg[q*DW+:DW]) *
          $signed(c1_data_reg[q*DW+:DW]);
    end
  end

  // c3: lower half of the power and the running sum read back
  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      c3_power_low_reg[q*(DW+1)+:DW+1] <= {1'b0, c2_square_reg[2*q*2*DW+:DW]} +
          {1'b0, c2_square_reg[(2*q+1)*2*DW+:DW]};
      c3_square_high_reg[2*q*DW+:DW] <= c2_square_reg[2*q*2*DW+DW+:DW];
      c3_square_high_reg[(2*q+1)*DW+:DW] <= c2_square_reg[(2*q+1)*2*DW+DW+:DW];
    end
    c3_acc_reg <= c2_reg[C_FIRST] ? {4 * PW{1'b0}} : acc_rd_data;
  end

  // c4: upper half of the power, then align both operands, keeping one bit for the rounding
  wire [  SW-1:0] c3_dacc = c3_reg[C_DACC+:SW];
  wire [  SW-1:0] c3_dp = c3_reg[C_DP+:SW];
  reg  [4*36-1:0] c3_power;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      c3_power[q*36+:36] = {
        c3_square_high_reg[2*q*DW+:DW] + c3_square_high_reg[(2*q+1)*DW+:DW] +
            {{DW - 1{1'b0}}, c3_power_low_reg[q*(DW+1)+DW]},
        c3_power_low_reg[q*(DW+1)+:DW]
      };
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      c4_power_reg[q*37+:37] <= {c3_power[q*36+:36], 1'b0} >> c3_dp;
      c4_acc_reg[q*33+:33]   <= {c3_acc_reg[q*PW+:PW], 1'b0} >> c3_dacc;
    end
  end

  // c5: round
  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      c5_power_reg[q*36+:36] <= c4_power_reg[q*37+1+:36] + {35'd0, c4_power_reg[q*37]};
      c5_acc_reg[q*32+:32]   <= c4_acc_reg[q*33+1+:32] + {31'd0, c4_acc_reg[q*33]};
    end
  end

  // c6: sum and saturate, then write
  reg [4*PW-1:0] sum_word;
  reg [    36:0] total;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      total = {1'b0, c5_power_reg[q*36+:36]} + {5'd0, c5_acc_reg[q*32+:32]};
      sum_word[q*PW+:PW] = (total[36:32] != 5'd0) ? {PW{1'b1}} : total[PW-1:0];
    end
  end

  reg [C_W-1:0] c6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_wr_en <= 1'b0;
      fin_wr_en <= 1'b0;
    end else begin
      acc_wr_en <= c5_valid_reg && !c5_reg[C_FINAL];
      fin_wr_en <= c5_valid_reg && c5_reg[C_FINAL];
    end
  end

  always @(posedge clk) begin
    c6_reg       <= c5_reg;
    acc_wr_addr  <= c5_reg[C_SUM_ADDR+:AW];
    acc_wr_data  <= sum_word;
    fin_wr_addr  <= c5_reg[C_ADDR+:AW];
    fin_wr_log2n <= c5_reg[C_LOG2N+:4];
    fin_wr_data  <= sum_word;
  end

  // first-pass sum over the final words, lower halves one stage ahead of the upper halves
  localparam HW = PW / 2;
  reg                       c7_valid_reg;
  reg [            C_W-1:0] c7_reg;
  reg [             HW+1:0] c7_half_sum_reg;
  reg [               HW:0] c7_pair_low_reg;
  reg [               HW:0] c7_pair_high_reg;
  reg                       c8_valid_reg;
  reg [            C_W-1:0] c8_reg;
  reg [               33:0] c8_beat_reg;
  reg [               31:0] sum_low_reg;
  reg [               15:0] sum_high_reg;
  reg [                2:0] sum_carry_reg;
  reg                       c9_end_reg;
  reg [            C_W-1:0] c9_reg;
  reg                       c10_end_reg;
  reg [            C_W-1:0] c10_reg;
  reg [`IPR_PROF_SUM_W-1:0] c10_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c7_valid_reg <= 1'b0;
      c8_valid_reg <= 1'b0;
      c9_end_reg   <= 1'b0;
      c10_end_reg  <= 1'b0;
    end else begin
      c7_valid_reg <= fin_wr_en;
      c8_valid_reg <= c7_valid_reg;
      c9_end_reg   <= c8_valid_reg && c8_reg[C_LAST];
      c10_end_reg  <= c9_end_reg;
    end
  end

  // four lower halves summed at c7, the upper halves and their carry at c8
  wire [HW+1:0] half_sum = {2'd0, fin_wr_data[0*PW+:HW]} + {2'd0, fin_wr_data[1*PW+:HW]} +
      {2'd0, fin_wr_data[2*PW+:HW]} + {2'd0, fin_wr_data[3*PW+:HW]};
  wire [HW+1:0] c7_upper_sum = {1'b0, c7_pair_low_reg} + {1'b0, c7_pair_high_reg} +
      {{HW{1'b0}}, c7_half_sum_reg[HW+:2]};

  // the low word's carry reaches the high word one cycle later
  wire c8_job_first = c8_valid_reg && c8_reg[C_JOB_FIRST];
  wire [34:0] low_next = {3'd0, c8_job_first ? 32'd0 : sum_low_reg} + {1'b0, c8_beat_reg};

  always @(posedge clk) begin
    c7_reg           <= c6_reg;
    c7_half_sum_reg  <= half_sum;
    c7_pair_low_reg  <= {1'b0, fin_wr_data[0*PW+HW+:HW]} + {1'b0, fin_wr_data[1*PW+HW+:HW]};
    c7_pair_high_reg <= {1'b0, fin_wr_data[2*PW+HW+:HW]} + {1'b0, fin_wr_data[3*PW+HW+:HW]};
    c8_reg           <= c7_reg;
    c8_beat_reg      <= {c7_upper_sum, c7_half_sum_reg[HW-1:0]};
    c9_reg           <= c8_reg;
    c10_reg          <= c9_reg;
    c10_sum_reg      <= {sum_high_reg + {13'd0, sum_carry_reg}, sum_low_reg};
    if (c8_valid_reg) begin
      sum_low_reg   <= low_next[31:0];
      sum_carry_reg <= low_next[34:32];
    end else begin
      sum_carry_reg <= 3'd0;
    end
    if (c8_job_first) begin
      sum_high_reg <= 16'd0;
    end else begin
      sum_high_reg <= sum_high_reg + {13'd0, sum_carry_reg};
    end
  end

  // announcement queue
  wire [XW-1:0] c10_e = c10_reg[C_E+:XW];
  wire [EW-1:0] final_exp = ($signed(
      c10_e
  ) > $signed(
      10'sd127
  )) ? 8'sd127 : ($signed(
      c10_e
  ) < -$signed(
      10'sd128
  )) ? -8'sd128 : c10_e[EW-1:0];

  wire [PF_W:0] pf_in = {
    c10_reg[C_PASS],
    c10_reg[C_TAG+:TW],
    c10_reg[C_FO+:3],
    c10_reg[C_ROOT+:6],
    {1'b0, c10_reg[C_BASE+:AW]},
    c10_reg[C_LOG2N+:4],
    final_exp,
    c10_sum_reg,
    c10_reg[C_PF_LAST]
  };
  wire [PF_W:0] pf_out;

  // at most one announcement per claimed slot is outstanding, so the queue never fills
  /* verilator lint_off UNUSEDSIGNAL */
  wire announce_ready;
  wire [5:0] announce_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ipr_fifo #(
      .WIDTH(PF_W + 1),
      .DEPTH(NSLOT)
  ) u_announce (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c10_end_reg),
      .in_ready (announce_ready),
      .in_data  (pf_in),
      .out_valid(pf_valid),
      .out_ready(pf_ready),
      .out_data (pf_out),
      .count    (announce_count)
  );

  assign pf_tag   = pf_out[PF_W-1-:TW];
  assign pf_fo    = pf_out[PF_W-TW-1-:3];
  assign pf_root  = pf_out[PF_W-TW-4-:6];
  assign pf_base  = pf_out[PF_W-TW-10-:12];
  assign pf_log2n = pf_out[PF_W-TW-22-:4];
  assign pf_exp   = pf_out[PF_W-TW-26-:EW];
  assign pf_sum   = pf_out[1+:48];
  assign pf_last  = pf_out[0];
  assign pf_pass  = pf_out[PF_W];

endmodule
