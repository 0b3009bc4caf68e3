`include "ipr_defs.vh"

module ipr_bx_fir #(
    parameter FILTER = 0,
    parameter DECIM  = 2,
    parameter NACC   = 34
) (
    input wire clk,
    input wire rst_n,

    // branch of the first input round after an arm
    input wire [1:0] rho0,

    input wire                    in_valid,
    input wire [`IPR_PHASE_W-1:0] in_pair,
    input wire                    in_arm,
    input wire [ 2*`IPR_IQ_W-1:0] in_data,

    output reg                    out_valid,
    output reg [`IPR_PHASE_W-1:0] out_pair,
    output reg                    out_arm,
    output reg [ 2*`IPR_IQ_W-1:0] out_data
);

  localparam SW = `IPR_SAMPLE_W;
  localparam CW = 16;
  localparam ACC_W = 32;
  localparam NROW = 16;
  localparam [1:0] BRANCH_LAST = DECIM - 1;
  localparam [ACC_W-1:0] ROUND_HALF = 32'd16384;
  localparam signed [ACC_W-SW:0] SAT_MAX = 17'sd32767;
  localparam signed [ACC_W-SW:0] SAT_MIN = -17'sd32768;

  reg        [             1:0] rho_reg;
  reg                           arm_pend_reg;
  wire       [             1:0] rho = in_arm ? rho0 : rho_reg;
  wire                          complete = in_valid & (rho == 2'd0);

  wire       [     NACC*CW-1:0] coef;

  // input stage
  reg                           e1_valid_reg;
  reg        [`IPR_PHASE_W-1:0] e1_pair_reg;
  reg                           e1_done_reg;
  reg                           e1_arm_reg;
  reg        [     NACC*CW-1:0] e1_coef_reg;
  reg        [ 2*`IPR_IQ_W-1:0] e1_data_reg;

  // products
  reg                           e2_valid_reg;
  reg        [`IPR_PHASE_W-1:0] e2_pair_reg;
  reg                           e2_done_reg;
  reg                           e2_arm_reg;
  reg        [             3:0] e2_select_reg                       [       0:3];
  reg        [        NROW-1:0] e2_write_reg;
  reg signed [       ACC_W-1:0] prod_reg                            [0:4*NACC-1];

  // accumulation, one row of partial sums for each lane, component and pair
  wire       [  NACC*ACC_W-1:0] acc_row                             [  0:NROW-1];
  reg        [  NACC*ACC_W-1:0] acc_sel                             [       0:3];
  reg        [  NACC*ACC_W-1:0] acc_next                            [       0:3];
  reg signed [       ACC_W-1:0] sum                                 [0:4*NACC-1];
  reg                           e3_valid_reg;
  reg        [`IPR_PHASE_W-1:0] e3_pair_reg;
  reg                           e3_arm_reg;
  reg signed [       ACC_W-1:0] result_reg                          [       0:3];

  reg signed [       ACC_W-1:0] rounded                             [       0:3];
  reg signed [      ACC_W-SW:0] scaled                              [       0:3];

  integer                       lane;
  integer                       comp;
  integer                       a;
  integer                       p;

  generate
    if (FILTER == 0) begin : g_hb
      ipr_bx_coef_hb u_coef (
          .branch(rho),
          .coef  (coef)
      );
    end else if (FILTER == 1) begin : g_d3
      ipr_bx_coef_d3 u_coef (
          .branch(rho),
          .coef  (coef)
      );
    end else begin : g_hbs
      ipr_bx_coef_hbs u_coef (
          .branch(rho),
          .coef  (coef)
      );
    end
  endgenerate

  // branch of each round, counted down once per round
  always @(posedge clk) begin
    if (!rst_n) begin
      rho_reg      <= 2'd0;
      arm_pend_reg <= 1'b0;
    end else if (in_valid) begin
      if (in_pair == 2'd3) begin
        rho_reg <= (rho == 2'd0) ? BRANCH_LAST : rho - 1'b1;
      end
      if (complete & (in_pair == 2'd3)) begin
        arm_pend_reg <= 1'b0;
      end else if (in_arm) begin
        arm_pend_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e2_write_reg <= {NROW{1'b0}};
      e3_valid_reg <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      e1_valid_reg <= in_valid;
      e2_valid_reg <= e1_valid_reg;
      for (p = 0; p < NROW; p = p + 1) begin
        e2_write_reg[p] <= e1_valid_reg & (e1_pair_reg == p[1:0]);
      end
      e3_valid_reg <= e2_valid_reg & e2_done_reg;
      out_valid    <= e3_valid_reg;
    end
  end

  always @(posedge clk) begin
    e1_pair_reg <= in_pair;
    e1_done_reg <= complete;
    e1_arm_reg  <= complete & (in_arm | arm_pend_reg);
    e1_coef_reg <= coef;
    e1_data_reg <= in_data;
  end

  always @(posedge clk) begin
    e2_pair_reg <= e1_pair_reg;
    e2_done_reg <= e1_done_reg;
    e2_arm_reg  <= e1_arm_reg;
    for (comp = 0; comp < 4; comp = comp + 1) begin
      for (p = 0; p < 4; p = p + 1) begin
        e2_select_reg[comp][p] <= e1_pair_reg == p[1:0];
      end
    end
    for (lane = 0; lane < 2; lane = lane + 1) begin
      for (comp = 0; comp < 2; comp = comp + 1) begin
        for (a = 0; a < NACC; a = a + 1) begin
          prod_reg[(2*lane+comp)*NACC+a] <= $signed(e1_data_reg[32*lane+SW*comp+:SW]) *
              $signed(e1_coef_reg[CW*a+:CW]);
        end
      end
    end
  end

  // the pair select is decoded a stage early and kept once for each row group, so that
  // the row multiplexers see a short, lightly loaded select
  always @(*) begin
    for (comp = 0; comp < 4; comp = comp + 1) begin
      acc_sel[comp] = {NACC * ACC_W{1'b0}};
      for (p = 0; p < 4; p = p + 1) begin
        acc_sel[comp] = acc_sel[comp] | (acc_row[4*comp+p] & {NACC * ACC_W{e2_select_reg[comp][p]}});
      end
    end
  end

  // add the products to the partial sums of this stream pair
  always @(*) begin
    for (comp = 0; comp < 4; comp = comp + 1) begin
      for (a = 0; a < NACC; a = a + 1) begin
        sum[comp*NACC+a] = $signed(acc_sel[comp][ACC_W*a+:ACC_W]) + prod_reg[comp*NACC+a];
      end
    end
  end

  // the completed sum leaves and the others move down one place
  always @(*) begin
    for (comp = 0; comp < 4; comp = comp + 1) begin
      for (a = 0; a < NACC; a = a + 1) begin
        if (!e2_done_reg) begin
          acc_next[comp][ACC_W*a+:ACC_W] = sum[comp*NACC+a];
        end else if (a < NACC - 1) begin
          acc_next[comp][ACC_W*a+:ACC_W] = sum[comp*NACC+a+1];
        end else begin
          acc_next[comp][ACC_W*a+:ACC_W] = {ACC_W{1'b0}};
        end
      end
    end
  end

  // rows are registers rather than an array so that no memory is inferred
  genvar row;
  generate
    for (row = 0; row < NROW; row = row + 1) begin : g_acc
      reg [NACC*ACC_W-1:0] acc_reg;

      always @(posedge clk) begin
        if (e2_write_reg[row]) begin
          acc_reg <= acc_next[row/4];
        end
      end

      assign acc_row[row] = acc_reg;
    end
  endgenerate

  always @(posedge clk) begin
    e3_pair_reg <= e2_pair_reg;
    e3_arm_reg  <= e2_arm_reg;
    if (e2_valid_reg) begin
      for (comp = 0; comp < 4; comp = comp + 1) begin
        result_reg[comp] <= sum[comp*NACC];
      end
    end
  end

  // round and saturate
  always @(*) begin
    for (comp = 0; comp < 4; comp = comp + 1) begin
      rounded[comp] = result_reg[comp] + $signed(ROUND_HALF);
      scaled[comp]  = rounded[comp][ACC_W-1:SW-1];
    end
  end

  always @(posedge clk) begin
    out_pair <= e3_pair_reg;
    out_arm  <= e3_arm_reg;
    for (comp = 0; comp < 4; comp = comp + 1) begin
      if (scaled[comp] > SAT_MAX) begin
        out_data[SW*comp+:SW] <= SAT_MAX[SW-1:0];
      end else if (scaled[comp] < SAT_MIN) begin
        out_data[SW*comp+:SW] <= SAT_MIN[SW-1:0];
      end else begin
        out_data[SW*comp+:SW] <= scaled[comp][SW-1:0];
      end
    end
  end

endmodule
