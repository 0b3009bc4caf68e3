`include "ipr_defs.vh"

module ipr_rg_inv #(
    parameter LEN0 = 139,
    parameter LEN1 = 571,
    parameter LEN2 = 839,
    parameter LEN3 = 1151
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [   `IPR_ROOT_U_W-1:0] start_u,
    input  wire [    `IPR_LCODE_W-1:0] start_lcode,
    output wire                        busy,
    output wire                        init_valid,
    input  wire                        init_ready,
    output wire [    `IPR_LCODE_W-1:0] init_lcode,
    output wire [4*`IPR_RESIDUE_W-1:0] init_r,
    output wire [4*`IPR_RESIDUE_W-1:0] init_d,
    output wire [  `IPR_RESIDUE_W-1:0] init_e
);

  localparam TAG_W = 4;

  function integer bit_length;
    input integer value;
    integer v;
    begin
      bit_length = 0;
      for (v = value; v > 0; v = v >> 1) begin
        bit_length = bit_length + 1;
      end
    end
  endfunction

  localparam integer N0_INT = bit_length(LEN0);
  localparam integer N1_INT = bit_length(LEN1);
  localparam integer N2_INT = bit_length(LEN2);
  localparam integer N3_INT = bit_length(LEN3);
  localparam [3:0] N0 = N0_INT[3:0];
  localparam [3:0] N1 = N1_INT[3:0];
  localparam [3:0] N2 = N2_INT[3:0];
  localparam [3:0] N3 = N3_INT[3:0];

  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REDUCE = 3'd1;
  localparam [2:0] ST_EXP = 3'd2;
  localparam [2:0] ST_SETUP = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // result tags
  localparam [TAG_W-1:0] TG_BASE = 4'd0;
  localparam [TAG_W-1:0] TG_RES = 4'd1;
  localparam [TAG_W-1:0] TG_V1 = 4'd2;
  localparam [TAG_W-1:0] TG_V3 = 4'd3;
  localparam [TAG_W-1:0] TG_R2 = 4'd4;
  localparam [TAG_W-1:0] TG_D0 = 4'd5;
  localparam [TAG_W-1:0] TG_D1 = 4'd6;
  localparam [TAG_W-1:0] TG_D2 = 4'd7;
  localparam [TAG_W-1:0] TG_D3 = 4'd8;
  localparam [TAG_W-1:0] TG_E = 4'd9;

  localparam [3:0] EXP_LAST_CNT = 4'd4;
  localparam [3:0] SETUP_LAST_CNT = 4'd12;

  reg [2:0] state_reg;
  reg [3:0] cnt_reg;
  reg [3:0] bit_reg;
  reg [`IPR_LCODE_W-1:0] lcode_reg;
  reg [`IPR_RESIDUE_W-1:0] base_reg;
  reg [`IPR_RESIDUE_W-1:0] res_reg;
  reg [`IPR_RESIDUE_W-1:0] v1_reg;
  reg [`IPR_RESIDUE_W-1:0] v3_reg;
  reg [`IPR_RESIDUE_W-1:0] r2_reg;
  reg [`IPR_RESIDUE_W-1:0] d0_reg;
  reg [`IPR_RESIDUE_W-1:0] d1_reg;
  reg [`IPR_RESIDUE_W-1:0] d2_reg;
  reg [`IPR_RESIDUE_W-1:0] d3_reg;
  reg [`IPR_RESIDUE_W-1:0] e_reg;

  reg [`IPR_SEQ_LEN_W-1:0] len;
  reg [3:0] nbits;

  always @(*) begin
    case (lcode_reg)
      2'd0: begin
        len   = LEN0[10:0];
        nbits = N0;
      end
      2'd1: begin
        len   = LEN1[10:0];
        nbits = N1;
      end
      2'd2: begin
        len   = LEN2[10:0];
        nbits = N2;
      end
      default: begin
        len   = LEN3[10:0];
        nbits = N3;
      end
    endcase
  end

  wire [              10:0] exponent = len - 11'd2;
  // the exponent is 11 bits wide and bit_reg stops below nbits, the padding
  // only closes the decode
  wire [              15:0] exponent_pad = {5'd0, exponent};

  // issue schedule
  reg                       mm_valid;
  reg  [`IPR_RESIDUE_W-1:0] mm_a;
  reg  [`IPR_RESIDUE_W-1:0] mm_b;
  reg  [               1:0] mm_add;
  reg  [         TAG_W-1:0] mm_tag;
  reg  [  `IPR_LCODE_W-1:0] mm_lcode;

  always @(*) begin
    mm_valid = 1'b0;
    mm_a     = res_reg;
    mm_b     = 11'd1;
    mm_add   = 2'd0;
    mm_tag   = TG_BASE;
    mm_lcode = lcode_reg;
    case (state_reg)
      ST_IDLE: begin
        mm_valid = start;
        mm_a     = start_u;
        mm_lcode = start_lcode;
      end
      ST_EXP: begin
        if (cnt_reg == 4'd0) begin
          mm_valid = 1'b1;
          mm_a     = base_reg;
          mm_b     = base_reg;
        end else if (cnt_reg == 4'd1) begin
          mm_valid = exponent_pad[bit_reg];
          mm_b     = base_reg;
          mm_tag   = TG_RES;
        end
      end
      ST_SETUP: begin
        mm_valid = (cnt_reg >= 4'd1) && (cnt_reg <= 4'd8);
        case (cnt_reg)
          4'd1: begin
            mm_b   = 11'd1;
            mm_add = 2'd1;
            mm_tag = TG_V1;
          end
          4'd2: begin
            mm_b   = 11'd9;
            mm_add = 2'd3;
            mm_tag = TG_V3;
          end
          4'd3: begin
            mm_b   = 11'd2;
            mm_add = 2'd1;
            mm_tag = TG_R2;
          end
          4'd4: begin
            mm_b   = 11'd8;
            mm_add = 2'd2;
            mm_tag = TG_D0;
          end
          4'd5: begin
            mm_b   = 11'd12;
            mm_add = 2'd2;
            mm_tag = TG_D1;
          end
          4'd6: begin
            mm_b   = 11'd16;
            mm_add = 2'd2;
            mm_tag = TG_D2;
          end
          4'd7: begin
            mm_b   = 11'd20;
            mm_add = 2'd2;
            mm_tag = TG_D3;
          end
          default: begin
            mm_b   = 11'd16;
            mm_add = 2'd0;
            mm_tag = TG_E;
          end
        endcase
      end
      default: begin
        mm_valid = 1'b0;
      end
    endcase
  end

  wire                      wb_valid;
  wire [         TAG_W-1:0] wb_tag;
  wire [`IPR_RESIDUE_W-1:0] wb_value;

  ipr_rg_modmul #(
      .LEN0 (LEN0),
      .LEN1 (LEN1),
      .LEN2 (LEN2),
      .LEN3 (LEN3),
      .TAG_W(TAG_W)
  ) u_modmul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mm_valid),
      .in_lcode (mm_lcode),
      .in_a     (mm_a),
      .in_b     (mm_b),
      .in_add   (mm_add),
      .in_tag   (mm_tag),
      .out_valid(wb_valid),
      .out_tag  (wb_tag),
      .out_value(wb_value)
  );

  // sequencing
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      cnt_reg   <= 4'd0;
      bit_reg   <= 4'd0;
      lcode_reg <= 2'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_REDUCE;
            cnt_reg   <= 4'd1;
            lcode_reg <= start_lcode;
          end
        end
        ST_REDUCE: begin
          if (cnt_reg == EXP_LAST_CNT) begin
            state_reg <= ST_EXP;
            cnt_reg   <= 4'd0;
            bit_reg   <= 4'd0;
          end else begin
            cnt_reg <= cnt_reg + 4'd1;
          end
        end
        ST_EXP: begin
          if (cnt_reg == EXP_LAST_CNT) begin
            cnt_reg <= 4'd0;
            if (bit_reg == nbits - 4'd1) begin
              state_reg <= ST_SETUP;
            end else begin
              bit_reg <= bit_reg + 4'd1;
            end
          end else begin
            cnt_reg <= cnt_reg + 4'd1;
          end
        end
        ST_SETUP: begin
          if (cnt_reg == SETUP_LAST_CNT) begin
            state_reg <= ST_DONE;
            cnt_reg   <= 4'd0;
          end else begin
            cnt_reg <= cnt_reg + 4'd1;
          end
        end
        ST_DONE: begin
          if (init_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // result write-back
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && start) begin
      res_reg <= 11'd1;
    end
    if (wb_valid) begin
      case (wb_tag)
        TG_BASE: base_reg <= wb_value;
        TG_RES:  res_reg <= wb_value;
        TG_V1:   v1_reg <= wb_value;
        TG_V3:   v3_reg <= wb_value;
        TG_R2:   r2_reg <= wb_value;
        TG_D0:   d0_reg <= wb_value;
        TG_D1:   d1_reg <= wb_value;
        TG_D2:   d2_reg <= wb_value;
        TG_D3:   d3_reg <= wb_value;
        default: e_reg <= wb_value;
      endcase
    end
  end

  // times (L + 1)/2 mod L
  wire [11:0] v1_odd = {1'b0, v1_reg} + {1'b0, len};
  wire [11:0] v3_odd = {1'b0, v3_reg} + {1'b0, len};
  wire [`IPR_RESIDUE_W-1:0] r1 = v1_reg[0] ? v1_odd[11:1] : {1'b0, v1_reg[10:1]};
  wire [`IPR_RESIDUE_W-1:0] r3 = v3_reg[0] ? v3_odd[11:1] : {1'b0, v3_reg[10:1]};

  assign busy       = (state_reg != ST_IDLE);
  assign init_valid = (state_reg == ST_DONE);
  assign init_lcode = lcode_reg;
  assign init_r     = {r3, r2_reg, r1, 11'd0};
  assign init_d     = {d3_reg, d2_reg, d1_reg, d0_reg};
  assign init_e     = e_reg;

  wire unused_ok = &{1'b0, v1_odd[0], v3_odd[0]};

endmodule
