`include "ipr_defs.vh"

module ipr_fft_twiddle (
    input wire [`IPR_TWIDDLE_INDEX_W-1:0] index,
    output reg [`IPR_TWIDDLE_W-1:0] tw_cos,
    output reg [`IPR_TWIDDLE_W-1:0] tw_sin
);

  localparam TW_W = `IPR_TWIDDLE_W;
  localparam OCTANT = 1024;

  wire [                 1:0] quadrant = index[12:11];
  wire [                10:0] offset = index[10:0];
  wire                        direct = (offset <= OCTANT);
  wire [                10:0] mirror = 11'd0 - offset;
  wire [                10:0] octant_addr = direct ? offset : mirror;
  wire [2*`IPR_TWIDDLE_W-1:0] octant_value;

  ipr_fft_twiddle_octant u_octant (
      .addr (octant_addr),
      .value(octant_value)
  );

  wire [TW_W-1:0] table_cos = octant_value[2*TW_W-1:TW_W];
  wire [TW_W-1:0] table_sin = octant_value[TW_W-1:0];
  wire [TW_W-1:0] base_cos = direct ? table_cos : table_sin;
  wire [TW_W-1:0] base_sin = direct ? table_sin : table_cos;

  // quadrant rotation
  always @(*) begin
    case (quadrant)
      2'd0: begin
        tw_cos = base_cos;
        tw_sin = base_sin;
      end
      2'd1: begin
        tw_cos = -base_sin;
        tw_sin = base_cos;
      end
      2'd2: begin
        tw_cos = -base_cos;
        tw_sin = -base_sin;
      end
      default: begin
        tw_cos = base_sin;
        tw_sin = -base_cos;
      end
    endcase
  end

endmodule
