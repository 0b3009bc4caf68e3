module ipr_div_pipe #(
    parameter WIDTH  = 16,
    parameter STAGES = 6,
    parameter TAG_W  = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire [ WIDTH-1:0] in_num,
    input  wire [ WIDTH-1:0] in_den,
    input  wire [ TAG_W-1:0] in_tag,
    output wire              out_valid,
    output wire [STAGES-1:0] out_quotient,
    output wire [ TAG_W-1:0] out_tag
);

  // quotient floor(num * 2^STAGES / den), valid for num < den
  reg     [STAGES-1:0] valid_reg;
  reg     [   WIDTH:0] rem_reg   [0:STAGES-1];
  reg     [ WIDTH-1:0] den_reg   [0:STAGES-1];
  reg     [STAGES-1:0] quot_reg  [0:STAGES-1];
  reg     [ TAG_W-1:0] tag_reg   [0:STAGES-1];

  reg     [ WIDTH+1:0] trial     [0:STAGES-1];
  reg     [ WIDTH+2:0] diff      [0:STAGES-1];

  integer              stage;

  always @(*) begin
    trial[0] = {1'b0, in_num, 1'b0};
    diff[0]  = {1'b0, trial[0]} - {3'b000, in_den};
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      trial[stage] = {rem_reg[stage-1], 1'b0};
      diff[stage]  = {1'b0, trial[stage]} - {3'b000, den_reg[stage-1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    rem_reg[0]  <= diff[0][WIDTH+2] ? trial[0][WIDTH:0] : diff[0][WIDTH:0];
    den_reg[0]  <= in_den;
    quot_reg[0] <= {{(STAGES - 1) {1'b0}}, ~diff[0][WIDTH+2]};
    tag_reg[0]  <= in_tag;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      rem_reg[stage]  <= diff[stage][WIDTH+2] ? trial[stage][WIDTH:0] : diff[stage][WIDTH:0];
      den_reg[stage]  <= den_reg[stage-1];
      quot_reg[stage] <= {quot_reg[stage-1][STAGES-2:0], ~diff[stage][WIDTH+2]};
      tag_reg[stage]  <= tag_reg[stage-1];
    end
  end

  assign out_valid    = valid_reg[STAGES-1];
  assign out_quotient = quot_reg[STAGES-1];
  assign out_tag      = tag_reg[STAGES-1];

endmodule
