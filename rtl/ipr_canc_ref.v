`include "ipr_defs.vh"

module ipr_canc_ref #(
    parameter POS_W  = `IPR_POS256_W,
    parameter RW     = `IPR_ROOT_W,
    parameter WORD_W = `IPR_OCC_WORDS_W
) (
    input wire clk,
    input wire rst_n,

    // occasion constants
    input wire [         WORD_W-1:0] cfg_words,
    input wire [`IPR_FFT_LOG2_W-1:0] cfg_ifft_log2,

    // one sequence a command
    input  wire             cmd_valid,
    output wire             cmd_ready,
    input  wire [POS_W-1:0] cmd_pos,
    input  wire [      1:0] cmd_offset,

    // words of the current sequence that may be produced
    input wire [WORD_W:0] step_limit,

    // root beats
    input  wire            rg_valid,
    output wire            rg_ready,
    input  wire [8*RW-1:0] rg_data,

    // reference words in store word order
    output reg              buf_wr_valid,
    output reg              buf_wr_last,
    output reg [WORD_W-1:0] buf_wr_word,
    output reg [  8*RW-1:0] buf_wr_data
);

  localparam LANES = 4;
  localparam IDX_W = 12;
  localparam HALF_W = 15;

  // stepping
  reg active_reg;
  reg [WORD_W-1:0] word_reg;
  reg [POS_W-1:0] base_reg;
  reg [POS_W-1:0] pos1_reg;
  reg [POS_W-1:0] pos2_reg;
  reg [POS_W-1:0] pos3_reg;
  reg [POS_W-1:0] pos4_reg;
  reg [1:0] offset_reg;

  wire [POS_W-1:0] phase_mask = ({{(POS_W - 1) {1'b0}}, 1'b1} << ({1'b0, cfg_ifft_log2} + 5'd8)) - 1'b1;
  wire [POS_W-1:0] cmd_pos_masked = cmd_pos & phase_mask;
  wire last_step = (word_reg == cfg_words - 1'b1);
  wire step_allowed = active_reg && ({1'b0, word_reg} < step_limit);
  wire step = step_allowed && (last_step || rg_valid);
  wire take_cmd = cmd_valid && cmd_ready;

  assign cmd_ready = !active_reg || (step && last_step);
  assign rg_ready  = step_allowed && !last_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (take_cmd) begin
      active_reg <= 1'b1;
    end else if (step && last_step) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_cmd) begin
      word_reg   <= {WORD_W{1'b0}};
      base_reg   <= {POS_W{1'b0}};
      pos1_reg   <= cmd_pos_masked;
      pos2_reg   <= (cmd_pos_masked << 1) & phase_mask;
      pos3_reg   <= (cmd_pos_masked + (cmd_pos_masked << 1)) & phase_mask;
      pos4_reg   <= (cmd_pos_masked << 2) & phase_mask;
      offset_reg <= cmd_offset;
    end else if (step) begin
      word_reg <= word_reg + 1'b1;
      base_reg <= (base_reg + pos4_reg) & phase_mask;
    end
  end

  // r1: exact phase of each lane
  reg                   r1_valid_reg;
  reg                   r1_first_reg;
  reg                   r1_last_reg;
  reg [     WORD_W-1:0] r1_word_reg;
  reg [            1:0] r1_offset_reg;
  reg [       8*RW-1:0] r1_beat_reg;
  reg [LANES*POS_W-1:0] r1_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= step;
    end
  end

  always @(posedge clk) begin
    r1_first_reg <= (word_reg == {WORD_W{1'b0}});
    r1_last_reg <= last_step;
    r1_word_reg <= word_reg;
    r1_offset_reg <= offset_reg;
    r1_beat_reg <= last_step ? {8 * RW{1'b0}} : rg_data;
    r1_phase_reg <= {
      (base_reg + pos3_reg) & phase_mask,
      (base_reg + pos2_reg) & phase_mask,
      (base_reg + pos1_reg) & phase_mask,
      base_reg
    };
  end

  // r2: table index, rounded to 1/4096 of a turn
  wire    [        POS_W:0] index_round = {{POS_W{1'b0}}, 1'b1} << (cfg_ifft_log2 - 4'd5);
  wire    [            3:0] index_shift = cfg_ifft_log2 - 4'd4;

  reg                       r2_valid_reg;
  reg                       r2_first_reg;
  reg                       r2_last_reg;
  reg     [     WORD_W-1:0] r2_word_reg;
  reg     [            1:0] r2_offset_reg;
  reg     [       8*RW-1:0] r2_beat_reg;
  reg     [LANES*IDX_W-1:0] r2_index_reg;
  reg     [LANES*IDX_W-1:0] index;
  reg     [        POS_W:0] index_sum;
  reg     [        POS_W:0] index_full;
  integer                   lane;
  integer                   n;

  always @(*) begin
    for (n = 0; n < LANES; n = n + 1) begin
      index_sum = {1'b0, r1_phase_reg[n*POS_W+:POS_W]} + index_round;
      index_full = index_sum >> index_shift;
      index[n*IDX_W+:IDX_W] = index_full[IDX_W-1:0];
    end
  end

  wire unused_ok = &{1'b0, index_full[POS_W:IDX_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r2_first_reg  <= r1_first_reg;
    r2_last_reg   <= r1_last_reg;
    r2_word_reg   <= r1_word_reg;
    r2_offset_reg <= r1_offset_reg;
    r2_beat_reg   <= r1_beat_reg;
    r2_index_reg  <= index;
  end

  // r3: quarter-wave table
  wire [2*HALF_W-1:0] table_word[0:LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      ipr_rg_table u_table (
          .addr(r2_index_reg[g*IDX_W+:10]),
          .data(table_word[g])
      );
    end
  endgenerate

  reg                      r3_valid_reg;
  reg                      r3_first_reg;
  reg                      r3_last_reg;
  reg [        WORD_W-1:0] r3_word_reg;
  reg [               1:0] r3_offset_reg;
  reg [          8*RW-1:0] r3_beat_reg;
  reg [LANES*2*HALF_W-1:0] r3_table_reg;
  reg [       LANES*2-1:0] r3_quadrant_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
    end
  end

  always @(posedge clk) begin
    r3_first_reg  <= r2_first_reg;
    r3_last_reg   <= r2_last_reg;
    r3_word_reg   <= r2_word_reg;
    r3_offset_reg <= r2_offset_reg;
    r3_beat_reg   <= r2_beat_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      r3_table_reg[lane*2*HALF_W+:2*HALF_W] <= table_word[lane];
      r3_quadrant_reg[lane*2+:2] <= r2_index_reg[lane*IDX_W+10+:2];
    end
  end

  // r4: quadrant rotation, conjugated
  function [2*RW-1:0] ramp;
    input [2*HALF_W-1:0] word;
    input [1:0] quadrant;
    reg [RW-1:0] cos_part;
    reg [RW-1:0] sin_part;
    reg [RW-1:0] ramp_i;
    reg [RW-1:0] ramp_q;
    begin
      cos_part = {1'b0, word[HALF_W-1:0]};
      sin_part = {1'b0, word[2*HALF_W-1:HALF_W]};
      case (quadrant)
        2'd0: begin
          ramp_i = cos_part;
          ramp_q = -sin_part;
        end
        2'd1: begin
          ramp_i = -sin_part;
          ramp_q = -cos_part;
        end
        2'd2: begin
          ramp_i = -cos_part;
          ramp_q = sin_part;
        end
        default: begin
          ramp_i = sin_part;
          ramp_q = cos_part;
        end
      endcase
      ramp = {ramp_q, ramp_i};
    end
  endfunction

  reg              r4_valid_reg;
  reg              r4_first_reg;
  reg              r4_last_reg;
  reg [WORD_W-1:0] r4_word_reg;
  reg [       1:0] r4_offset_reg;
  reg [  8*RW-1:0] r4_beat_reg;
  reg [  8*RW-1:0] r4_ramp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg;
    end
  end

  always @(posedge clk) begin
    r4_first_reg  <= r3_first_reg;
    r4_last_reg   <= r3_last_reg;
    r4_word_reg   <= r3_word_reg;
    r4_offset_reg <= r3_offset_reg;
    r4_beat_reg   <= r3_beat_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      r4_ramp_reg[lane*2*RW+:2*RW] <=
          ramp(r3_table_reg[lane*2*HALF_W+:2*HALF_W], r3_quadrant_reg[lane*2+:2]);
    end
  end

  // r5: four products per element
  localparam PW = 2 * RW;

  reg                  r5_valid_reg;
  reg                  r5_first_reg;
  reg                  r5_last_reg;
  reg [    WORD_W-1:0] r5_word_reg;
  reg [           1:0] r5_offset_reg;
  reg [LANES*4*PW-1:0] r5_product_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r5_valid_reg <= 1'b0;
    end else begin
      r5_valid_reg <= r4_valid_reg;
    end
  end

  always @(posedge clk) begin
    r5_first_reg  <= r4_first_reg;
    r5_last_reg   <= r4_last_reg;
    r5_word_reg   <= r4_word_reg;
    r5_offset_reg <= r4_offset_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      r5_product_reg[(4*lane+0)*PW+:PW] <= $signed(
          r4_beat_reg[2*lane*RW+:RW]
      ) * $signed(
          r4_ramp_reg[2*lane*RW+:RW]
      );
      r5_product_reg[(4*lane+1)*PW+:PW] <= $signed(
          r4_beat_reg[(2*lane+1)*RW+:RW]
      ) * $signed(
          r4_ramp_reg[(2*lane+1)*RW+:RW]
      );
      r5_product_reg[(4*lane+2)*PW+:PW] <= $signed(
          r4_beat_reg[2*lane*RW+:RW]
      ) * $signed(
          r4_ramp_reg[(2*lane+1)*RW+:RW]
      );
      r5_product_reg[(4*lane+3)*PW+:PW] <= $signed(
          r4_beat_reg[(2*lane+1)*RW+:RW]
      ) * $signed(
          r4_ramp_reg[2*lane*RW+:RW]
      );
    end
  end

  // r6: reference, rounded by 15 bits and saturated
  function [RW-1:0] round_sat;
    input [PW:0] sum;
    reg [PW:0] rounded;
    begin
      rounded = $signed(sum + (1 << 14)) >>> 15;
      if ($signed(rounded) > $signed(33'sd32767)) begin
        round_sat = 16'sh7fff;
      end else if ($signed(rounded) < -$signed(33'sd32768)) begin
        round_sat = 16'sh8000;
      end else begin
        round_sat = rounded[RW-1:0];
      end
    end
  endfunction

  reg              r6_valid_reg;
  reg              r6_first_reg;
  reg              r6_last_reg;
  reg [WORD_W-1:0] r6_word_reg;
  reg [       1:0] r6_offset_reg;
  reg [  8*RW-1:0] r6_ref_reg;
  reg [  8*RW-1:0] reference;
  reg [      PW:0] sum_i;
  reg [      PW:0] sum_q;

  always @(*) begin
    for (n = 0; n < LANES; n = n + 1) begin
      sum_i = {
        r5_product_reg[(4*n+1)*PW-1], r5_product_reg[(4*n+0)*PW+:PW]
      } - {
        r5_product_reg[(4*n+2)*PW-1], r5_product_reg[(4*n+1)*PW+:PW]
      };
      sum_q = {
        r5_product_reg[(4*n+3)*PW-1], r5_product_reg[(4*n+2)*PW+:PW]
      } + {
        r5_product_reg[(4*n+4)*PW-1], r5_product_reg[(4*n+3)*PW+:PW]
      };
      reference[2*n*RW+:RW] = round_sat(sum_i);
      reference[(2*n+1)*RW+:RW] = round_sat(sum_q);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r6_valid_reg <= 1'b0;
    end else begin
      r6_valid_reg <= r5_valid_reg;
    end
  end

  always @(posedge clk) begin
    r6_first_reg  <= r5_first_reg;
    r6_last_reg   <= r5_last_reg;
    r6_word_reg   <= r5_word_reg;
    r6_offset_reg <= r5_offset_reg;
    r6_ref_reg    <= reference;
  end

  // r7: element n to lane (BIN[f] + n) mod 4 of word floor((c + n) / 4)
  reg     [8*RW-1:0] prev_ref_reg;
  reg     [8*RW-1:0] aligned;
  reg     [     2:0] source;
  integer            k;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      source = {1'b1, k[1:0]} - {1'b0, r6_offset_reg};
      if (source[2]) begin
        aligned[k*2*RW+:2*RW] = r6_ref_reg[source[1:0]*2*RW+:2*RW];
      end else if (r6_first_reg) begin
        aligned[k*2*RW+:2*RW] = {2 * RW{1'b0}};
      end else begin
        aligned[k*2*RW+:2*RW] = prev_ref_reg[source[1:0]*2*RW+:2*RW];
      end
    end
  end

  always @(posedge clk) begin
    if (r6_valid_reg) begin
      prev_ref_reg <= r6_ref_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_valid <= 1'b0;
    end else begin
      buf_wr_valid <= r6_valid_reg;
    end
  end

  always @(posedge clk) begin
    buf_wr_last <= r6_last_reg;
    buf_wr_word <= r6_word_reg;
    buf_wr_data <= aligned;
  end

endmodule
