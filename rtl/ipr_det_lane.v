`include "ipr_defs.vh"

module ipr_det_lane #(
    parameter PIECE_W = 3 * `IPR_PROF_W + `IPR_PROF_BIN_W + 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    input  wire                       in_first,
    input  wire                       in_last,
    input  wire [`IPR_PROF_BIN_W-1:0] in_bin,
    input  wire [    `IPR_PROF_W-1:0] in_power,
    input  wire                       in_boundary,
    input  wire                       in_owned,
    input  wire [     `IPR_WIN_W-1:0] in_owner,
    output wire                       piece_wr_en,
    output wire [     `IPR_WIN_W-1:0] piece_wr_id,
    output wire [        PIECE_W-1:0] piece_wr_data,
    output wire [        PIECE_W-1:0] head,
    output wire                       head_at_boundary,
    output wire [    `IPR_PROF_W-1:0] first_power,
    output wire [    `IPR_PROF_W-1:0] last_power
);

  localparam PW = `IPR_PROF_W;

  reg flush_reg;
  reg open_reg;
  reg pending_reg;
  reg owned_reg;
  reg head_open_reg;
  reg [`IPR_WIN_W-1:0] owner_reg;
  reg [PW-1:0] max_reg;
  reg [`IPR_PROF_BIN_W-1:0] bin_reg;
  reg [PW-1:0] left_reg;
  reg [PW-1:0] right_reg;
  reg [PW-1:0] prev_reg;
  reg [PIECE_W-1:0] head_reg;
  reg head_boundary_reg;
  reg [PW-1:0] first_reg;

  // a piece closes at a boundary, or one cycle after the last bin of the quarter
  wire close_boundary = in_valid && in_boundary && !in_first && open_reg;
  wire close_end = flush_reg && open_reg;
  wire closing = close_boundary || close_end;
  wire [PW-1:0] close_right = (close_boundary && pending_reg) ? in_power : right_reg;
  wire [PIECE_W-1:0] record = {close_boundary, bin_reg, max_reg, left_reg, close_right};
  wire opening = in_valid && (in_first || in_boundary);
  wire larger = in_power > max_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg     <= 1'b0;
      open_reg      <= 1'b0;
      head_open_reg <= 1'b0;
    end else begin
      flush_reg <= in_valid && in_last;
      if (opening) begin
        open_reg      <= 1'b1;
        head_open_reg <= in_first;
      end else if (close_end) begin
        open_reg      <= 1'b0;
        head_open_reg <= 1'b0;
      end
    end
  end

  // running maximum of the open piece
  always @(posedge clk) begin
    if (opening) begin
      max_reg     <= in_power;
      bin_reg     <= in_bin;
      left_reg    <= prev_reg;
      pending_reg <= 1'b1;
      owned_reg   <= in_owned;
      owner_reg   <= in_owner;
    end else if (in_valid && larger) begin
      max_reg     <= in_power;
      bin_reg     <= in_bin;
      left_reg    <= prev_reg;
      pending_reg <= 1'b1;
    end else if (in_valid) begin
      if (pending_reg) begin
        right_reg <= in_power;
      end
      pending_reg <= 1'b0;
    end
    if (in_valid) begin
      prev_reg <= in_power;
    end
    if (in_valid && in_first) begin
      first_reg         <= in_power;
      head_boundary_reg <= in_boundary;
    end
    if (closing && head_open_reg) begin
      head_reg <= record;
    end
  end

  assign piece_wr_en      = closing && owned_reg;
  assign piece_wr_id      = owner_reg;
  assign piece_wr_data    = record;
  assign head             = head_reg;
  assign head_at_boundary = head_boundary_reg;
  assign first_power      = first_reg;
  assign last_power       = prev_reg;

endmodule
