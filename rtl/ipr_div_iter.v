module ipr_div_iter #(
    parameter NUM_W = 43,
    parameter DEN_W = 12,
    parameter QUO_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire [NUM_W-1:0] numerator,
    input  wire [DEN_W-1:0] denominator,
    output wire             busy,
    output wire             done,
    output wire [QUO_W-1:0] quotient
);

  localparam CNT_W = $clog2(NUM_W + 1);
  localparam [CNT_W-1:0] LAST_STEP = NUM_W - 1;

  reg              busy_reg;
  reg              done_reg;
  reg  [CNT_W-1:0] step_reg;
  reg  [NUM_W-1:0] shift_reg;
  reg  [DEN_W-1:0] den_reg;
  reg  [  DEN_W:0] rem_reg;

  // one restoring step a clock, numerator bits enter from the top
  wire [DEN_W+1:0] trial = {rem_reg, shift_reg[NUM_W-1]};
  wire [DEN_W+2:0] diff = {1'b0, trial} - {3'b000, den_reg};
  wire             fits = ~diff[DEN_W+2];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {CNT_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start && !busy_reg) begin
        busy_reg <= 1'b1;
        step_reg <= {CNT_W{1'b0}};
      end else if (busy_reg) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // the remainder stays below the denominator, so DEN_W+1 bits hold it
  always @(posedge clk) begin
    if (start && !busy_reg) begin
      shift_reg <= numerator;
      den_reg   <= denominator;
      rem_reg   <= {(DEN_W + 1) {1'b0}};
    end else if (busy_reg) begin
      shift_reg <= {shift_reg[NUM_W-2:0], fits};
      rem_reg   <= fits ? diff[DEN_W:0] : trial[DEN_W:0];
    end
  end

  assign busy     = busy_reg;
  assign done     = done_reg;
  assign quotient = shift_reg[QUO_W-1:0];

  wire unused_ok = &{1'b0, trial[DEN_W+1], diff[DEN_W+1]};

endmodule
