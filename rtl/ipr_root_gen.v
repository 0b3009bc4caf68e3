`include "ipr_defs.vh"

module ipr_root_gen #(
    parameter LEN0 = 139,
    parameter LEN1 = 571,
    parameter LEN2 = 839,
    parameter LEN3 = 1151
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        req_valid,
    output wire                        req_ready,
    input  wire [      `IPR_TAG_W-1:0] req_tag,
    input  wire [`IPR_ROOT_SLOT_W-1:0] req_root,
    input  wire [    `IPR_LCODE_W-1:0] req_lcode,
    output wire                        rt_rd_en,
    output wire [  `IPR_RT_ADDR_W-1:0] rt_rd_addr,
    input  wire [       `IPR_RT_W-1:0] rt_rd_data,
    output wire                        out_valid,
    input  wire                        out_ready,
    output wire [   8*`IPR_ROOT_W-1:0] out_data,
    output wire                        out_last
);

  localparam LANES = 4;
  localparam RES_W = `IPR_RESIDUE_W;
  localparam PROD_W = 27;
  localparam IDX_W = 12;
  localparam HALF_W = 15;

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

  function integer recip;
    input integer len;
    integer n;
    begin
      n     = bit_length(len);
      recip = (((1 << (n + 16)) / len) + 1) >> 1;
    end
  endfunction

  localparam integer K0_INT = recip(LEN0);
  localparam integer K1_INT = recip(LEN1);
  localparam integer K2_INT = recip(LEN2);
  localparam integer K3_INT = recip(LEN3);
  localparam integer S0_INT = bit_length(LEN0) + 3;
  localparam integer S1_INT = bit_length(LEN1) + 3;
  localparam integer S2_INT = bit_length(LEN2) + 3;
  localparam integer S3_INT = bit_length(LEN3) + 3;
  localparam [PROD_W-1:0] RND0 = 1 << (S0_INT - 1);
  localparam [PROD_W-1:0] RND1 = 1 << (S1_INT - 1);
  localparam [PROD_W-1:0] RND2 = 1 << (S2_INT - 1);
  localparam [PROD_W-1:0] RND3 = 1 << (S3_INT - 1);

  // request and root fetch, table data two clocks after the read
  reg                     fetch_reg;
  reg                     fetch_data_reg;
  reg  [`IPR_LCODE_W-1:0] fetch_lcode_reg;
  wire                    inv_busy;
  wire                    req_fire = req_valid & req_ready;

  assign req_ready  = ~inv_busy & ~fetch_reg & ~fetch_data_reg;
  assign rt_rd_en   = req_fire;
  assign rt_rd_addr = {req_tag, req_root};

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= 1'b0;
      fetch_data_reg <= 1'b0;
    end else begin
      fetch_reg <= req_fire;
      fetch_data_reg <= fetch_reg;
    end
  end

  always @(posedge clk) begin
    if (req_fire) begin
      fetch_lcode_reg <= req_lcode;
    end
  end

  // inverse and lane start values
  wire                    init_valid;
  wire                    init_ready;
  wire [`IPR_LCODE_W-1:0] init_lcode;
  wire [     4*RES_W-1:0] init_r;
  wire [     4*RES_W-1:0] init_d;
  wire [       RES_W-1:0] init_e;

  ipr_rg_inv #(
      .LEN0(LEN0),
      .LEN1(LEN1),
      .LEN2(LEN2),
      .LEN3(LEN3)
  ) u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (fetch_data_reg),
      .start_u    (rt_rd_data[`IPR_RT_U]),
      .start_lcode(fetch_lcode_reg),
      .busy       (inv_busy),
      .init_valid (init_valid),
      .init_ready (init_ready),
      .init_lcode (init_lcode),
      .init_r     (init_r),
      .init_d     (init_d),
      .init_e     (init_e)
  );

  // stream control
  reg                       active_reg;
  reg  [              11:0] remain_reg;
  reg  [  `IPR_LCODE_W-1:0] lcode_reg;
  reg  [         RES_W-1:0] r_reg                                                    [0:LANES-1];
  reg  [         RES_W-1:0] d_reg                                                    [0:LANES-1];
  reg  [         RES_W-1:0] e_reg;
  reg  [`IPR_SEQ_LEN_W-1:0] len;

  reg                       out_valid_reg;
  wire                      advance = ~out_valid_reg | out_ready;
  wire                      issue = active_reg & advance;
  wire                      issue_last = issue & (remain_reg <= 12'd4);
  wire                      load = init_valid & advance & (~active_reg | issue_last);

  assign init_ready = load;

  always @(*) begin
    case (lcode_reg)
      2'd0: len = LEN0[10:0];
      2'd1: len = LEN1[10:0];
      2'd2: len = LEN2[10:0];
      default: len = LEN3[10:0];
    endcase
  end

  function [RES_W-1:0] mod_add;
    input [RES_W-1:0] a;
    input [RES_W-1:0] b;
    input [RES_W-1:0] modulus;
    reg [  RES_W:0] sum;
    reg [RES_W+1:0] wrapped;
    begin
      sum     = {1'b0, a} + {1'b0, b};
      wrapped = {1'b0, sum} - {2'b00, modulus};
      mod_add = wrapped[RES_W+1] ? sum[RES_W-1:0] : wrapped[RES_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
    end else if (issue_last) begin
      active_reg <= 1'b0;
    end
  end

  integer lane;

  always @(posedge clk) begin
    if (load) begin
      lcode_reg <= init_lcode;
      e_reg     <= init_e;
      case (init_lcode)
        2'd0: remain_reg <= LEN0[11:0];
        2'd1: remain_reg <= LEN1[11:0];
        2'd2: remain_reg <= LEN2[11:0];
        default: remain_reg <= LEN3[11:0];
      endcase
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        r_reg[lane] <= init_r[lane*RES_W+:RES_W];
        d_reg[lane] <= init_d[lane*RES_W+:RES_W];
      end
    end else if (issue) begin
      remain_reg <= remain_reg - 12'd4;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        r_reg[lane] <= mod_add(r_reg[lane], d_reg[lane], len);
        d_reg[lane] <= mod_add(d_reg[lane], e_reg, len);
      end
    end
  end

  // valid, last and lane mask pipeline
  reg                    valid1_reg;
  reg                    valid2_reg;
  reg                    valid3_reg;
  reg                    last1_reg;
  reg                    last2_reg;
  reg                    last3_reg;
  reg                    out_last_reg;
  reg [             3:0] mask1_reg;
  reg [             3:0] mask2_reg;
  reg [             3:0] mask3_reg;
  reg [`IPR_LCODE_W-1:0] lcode1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg    <= 1'b0;
      valid2_reg    <= 1'b0;
      valid3_reg    <= 1'b0;
      out_valid_reg <= 1'b0;
    end else if (advance) begin
      valid1_reg    <= issue;
      valid2_reg    <= valid1_reg;
      valid3_reg    <= valid2_reg;
      out_valid_reg <= valid3_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      last1_reg    <= issue_last;
      last2_reg    <= last1_reg;
      last3_reg    <= last2_reg;
      out_last_reg <= last3_reg;
      mask1_reg    <= {remain_reg > 12'd3, remain_reg > 12'd2, remain_reg > 12'd1, 1'b1};
      mask2_reg    <= mask1_reg;
      mask3_reg    <= mask2_reg;
      lcode1_reg   <= lcode_reg;
    end
  end

  // phase times reciprocal
  reg [      15:0] recip_now;
  reg [PROD_W-1:0] prod1_reg [0:LANES-1];

  always @(*) begin
    case (lcode_reg)
      2'd0: recip_now = K0_INT[15:0];
      2'd1: recip_now = K1_INT[15:0];
      2'd2: recip_now = K2_INT[15:0];
      default: recip_now = K3_INT[15:0];
    endcase
  end

  always @(posedge clk) begin
    if (advance) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        prod1_reg[lane] <= r_reg[lane] * recip_now;
      end
    end
  end

  // rounded table index
  reg [PROD_W-1:0] rounded[0:LANES-1];
  reg [IDX_W-1:0] index2_reg[0:LANES-1];
  integer round_lane;

  always @(*) begin
    for (round_lane = 0; round_lane < LANES; round_lane = round_lane + 1) begin
      case (lcode1_reg)
        2'd0: rounded[round_lane] = (prod1_reg[round_lane] + RND0) >> S0_INT;
        2'd1: rounded[round_lane] = (prod1_reg[round_lane] + RND1) >> S1_INT;
        2'd2: rounded[round_lane] = (prod1_reg[round_lane] + RND2) >> S2_INT;
        default: rounded[round_lane] = (prod1_reg[round_lane] + RND3) >> S3_INT;
      endcase
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        index2_reg[lane] <= rounded[lane][IDX_W-1:0];
      end
    end
  end

  // quarter-wave lookup
  wire [2*HALF_W-1:0] table_word[0:LANES-1];
  reg  [2*HALF_W-1:0] table3_reg[0:LANES-1];
  reg  [         1:0] quad3_reg [0:LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      ipr_rg_table u_table (
          .addr(index2_reg[g][9:0]),
          .data(table_word[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        table3_reg[lane] <= table_word[lane];
        quad3_reg[lane]  <= index2_reg[lane][11:10];
      end
    end
  end

  // quadrant rotation and zero lanes
  function [2*`IPR_ROOT_W-1:0] rotate;
    input [2*HALF_W-1:0] word;
    input [1:0] quadrant;
    input keep;
    reg [`IPR_ROOT_W-1:0] cos_part;
    reg [`IPR_ROOT_W-1:0] sin_part;
    begin
      cos_part = {1'b0, word[HALF_W-1:0]};
      sin_part = {1'b0, word[2*HALF_W-1:HALF_W]};
      case (quadrant)
        2'd0: rotate = {sin_part, cos_part};
        2'd1: rotate = {cos_part, -sin_part};
        2'd2: rotate = {-sin_part, -cos_part};
        default: rotate = {-cos_part, sin_part};
      endcase
      if (!keep) begin
        rotate = {2 * `IPR_ROOT_W{1'b0}};
      end
    end
  endfunction

  reg [8*`IPR_ROOT_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (advance) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        out_data_reg[lane*2*`IPR_ROOT_W+:2*`IPR_ROOT_W] <=
            rotate(table3_reg[lane], quad3_reg[lane], mask3_reg[lane]);
      end
    end
  end

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign out_last  = out_last_reg;

  wire unused_ok = &{1'b0, rt_rd_data[15:11]};

endmodule
