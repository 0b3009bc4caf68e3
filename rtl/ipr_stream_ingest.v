`include "ipr_defs.vh"

module ipr_stream_ingest (
    input wire clk,
    input wire rst_n,

    // sample streams
    input  wire [`IPR_NSTREAM*`IPR_IQ_W-1:0] s_axis_rx_tdata,
    input  wire [          `IPR_NSTREAM-1:0] s_axis_rx_tuser,
    input  wire [          `IPR_NSTREAM-1:0] s_axis_rx_tvalid,
    output wire [          `IPR_NSTREAM-1:0] s_axis_rx_tready,
    input  wire                              soft_stop,

    // time base; rounds are taken from tm_round alone, so the strobe and
    // the phase are not used
    input wire                          tm_locked,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                          tm_strobe,
    input wire [      `IPR_PHASE_W-1:0] tm_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                          tm_round,
    input wire [       `IPR_TIME_W-1:0] tm_count,
    input wire [`IPR_SLOT_SAMPLE_W-1:0] tm_sample,

    // lanes
    output reg                            ing_valid,
    output reg [        `IPR_PHASE_W-1:0] ing_phase,
    output reg [`IPR_NLANE*`IPR_IQ_W-1:0] ing_data,
    output reg [          `IPR_NLANE-1:0] ing_bad,
    output reg [         `IPR_TIME_W-1:0] ing_time,

    // events
    output wire [`IPR_NSTREAM-1:0] ev_stream_err,
    output wire [`IPR_NSTREAM-1:0] ev_slip
);

  localparam NS = `IPR_NSTREAM;
  localparam IQ_W = `IPR_IQ_W;
  localparam TIME_W = `IPR_TIME_W;

  wire [NS*IQ_W-1:0] smp_data;
  wire [     NS-1:0] smp_bad;
  wire               slot_start = (tm_sample == 16'd0);

  reg  [ TIME_W-1:0] round_time_reg;
  reg  [        2:0] lane_step_reg;

  // tready follows the reset directly so that a sample in the first cycle
  // after reset is taken, and drops from the soft-reset request on
  assign s_axis_rx_tready = {NS{rst_n & ~soft_stop}};

  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_stream
      ipr_ing_stream u_stream (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_data   (s_axis_rx_tdata[s*IQ_W+:IQ_W]),
          .in_first  (s_axis_rx_tuser[s]),
          .in_write  (s_axis_rx_tvalid[s]),
          .locked    (tm_locked),
          .round     (tm_round),
          .slot_start(slot_start),
          .smp_data  (smp_data[s*IQ_W+:IQ_W]),
          .smp_bad   (smp_bad[s]),
          .ev_err    (ev_stream_err[s]),
          .ev_slip   (ev_slip[s])
      );
    end
  endgenerate

  // lane schedule, one stream pair per cycle after the round's read
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_step_reg  <= 3'd0;
      round_time_reg <= {TIME_W{1'b0}};
      ing_valid      <= 1'b0;
      ing_phase      <= 2'd0;
      ing_bad        <= 2'b00;
      ing_time       <= {TIME_W{1'b0}};
    end else begin
      if (tm_round) begin
        lane_step_reg  <= 3'd4;
        round_time_reg <= tm_count;
      end else if (lane_step_reg != 3'd0) begin
        lane_step_reg <= lane_step_reg - 1'b1;
      end

      // lanes run while unlocked as well, all damaged, so that an arm in
      // that time still meets its round
      ing_valid <= (lane_step_reg != 3'd0);
      ing_phase <= 2'd0 - lane_step_reg[1:0];
      ing_time  <= round_time_reg;
      case (lane_step_reg)
        3'd4: ing_bad <= smp_bad[1:0];
        3'd3: ing_bad <= smp_bad[3:2];
        3'd2: ing_bad <= smp_bad[5:4];
        default: ing_bad <= smp_bad[7:6];
      endcase
    end
  end

  always @(posedge clk) begin
    case (lane_step_reg)
      3'd4: ing_data <= smp_data[0*IQ_W+:2*IQ_W];
      3'd3: ing_data <= smp_data[2*IQ_W+:2*IQ_W];
      3'd2: ing_data <= smp_data[4*IQ_W+:2*IQ_W];
      default: ing_data <= smp_data[6*IQ_W+:2*IQ_W];
    endcase
  end

endmodule
