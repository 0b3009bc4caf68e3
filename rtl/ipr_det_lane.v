`include "ipr_defs.vh"

module ipr_det_lane #(
    parameter PIECE_W = 3 * `IPR_PROF_W + `IPR_PROF_BIN_W + 5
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
    output wire                       head_owned,
    output wire [    `IPR_PROF_W-1:0] first_power,
    output wire [    `IPR_PROF_W-1:0] second_power,
    output wire                       second_owned,
    output wire [    `IPR_PROF_W-1:0] last_power,
    output wire [    `IPR_PROF_W-1:0] second_last_power,
    output wire                       last_boundary,
    output wire                       tail_owned,
    output wire                       tail_plain,
    output wire                       lead_valid,
    output wire                       lead_edge,
    output wire                       lead_left_edge,
    output wire                       lead_ahead,
    output wire [`IPR_PROF_BIN_W-1:0] lead_bin,
    output wire [    `IPR_PROF_W-1:0] lead_centre,
    output wire [    `IPR_PROF_W-1:0] lead_left
);

  localparam PW = `IPR_PROF_W;
  // record flags above the bin
  localparam F_AFTER_GAP = `IPR_PROF_BIN_W + 3 * PW;
  localparam F_AFTER = F_AFTER_GAP + 1;
  localparam F_BEFORE_GAP = F_AFTER + 1;
  localparam F_BEFORE = F_BEFORE_GAP + 1;
  localparam F_CLOSE = F_BEFORE + 1;

  reg flush_reg;
  reg open_reg;
  reg pending_reg;
  reg owned_reg;
  reg plain_reg;
  reg head_open_reg;
  reg [`IPR_WIN_W-1:0] owner_reg;
  reg [PW-1:0] max_reg;
  reg [`IPR_PROF_BIN_W-1:0] bin_reg;
  reg [PW-1:0] left_reg;
  reg [PW-1:0] right_reg;
  reg [PW-1:0] prev_reg;
  reg [PW-1:0] prev2_reg;
  reg prev_boundary_reg;
  reg prev_first_reg;
  reg before_reg;
  reg before_gap_reg;
  reg [PW-1:0] outer_reg;
  reg [PIECE_W-1:0] head_reg;
  reg head_boundary_reg;
  reg head_owned_reg;
  reg [PW-1:0] first_reg;
  reg [PW-1:0] second_reg;
  reg second_owned_reg;

  // a piece closes at a boundary, or one cycle after the last bin of the quarter
  wire close_boundary = in_valid && in_boundary && !in_first && open_reg;
  wire close_end = flush_reg && open_reg;
  wire closing = close_boundary || close_end;
  wire [PW-1:0] close_right = (close_boundary && pending_reg) ? in_power : right_reg;
  wire opening = in_valid && (in_first || in_boundary);
  wire larger = in_power > max_reg;
  wire ahead = prev_reg >= in_power;

  // a first bin after a piece of no window in this quarter may step back one bin. Its right
  // neighbour then gives way to the bin two before, which only a peak that stepped reads,
  // because a peak that stays there fails the local maximum test.
  wire step_before = opening && !in_first && in_owned && !owned_reg && !plain_reg;

  // likewise a maximum on the last bin with a higher closing boundary gives up its left
  // neighbour for the bin after that boundary, which arrives a cycle later
  wire step_after = close_boundary && pending_reg && larger && !before_reg;

  // the first boundary of a quarter that starts inside a piece, when it is a first bin
  wire lead = opening && !in_first && in_owned && plain_reg;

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
      max_reg        <= in_power;
      bin_reg        <= in_bin;
      left_reg       <= prev_reg;
      pending_reg    <= 1'b1;
      owned_reg      <= in_owned;
      owner_reg      <= in_owner;
      plain_reg      <= in_first && !in_boundary;
      before_reg     <= step_before && ahead;
      before_gap_reg <= prev_boundary_reg;
      outer_reg      <= prev2_reg;
    end else if (in_valid && larger) begin
      max_reg     <= in_power;
      bin_reg     <= in_bin;
      left_reg    <= prev_reg;
      pending_reg <= 1'b1;
      before_reg  <= 1'b0;
    end else if (in_valid) begin
      if (pending_reg) begin
        right_reg <= in_power;
      end
      pending_reg <= 1'b0;
    end
    if (in_valid) begin
      prev_reg          <= in_power;
      prev2_reg         <= prev_reg;
      prev_boundary_reg <= in_boundary;
      prev_first_reg    <= in_first;
    end
    if (in_valid && in_first) begin
      first_reg         <= in_power;
      head_boundary_reg <= in_boundary;
      head_owned_reg    <= in_owned;
    end
    if (in_valid && prev_first_reg) begin
      second_reg       <= in_power;
      second_owned_reg <= in_owned;
    end
  end

  // pieces are written a cycle after they close
  reg write_reg;
  reg write_head_reg;
  reg [`IPR_WIN_W-1:0] write_id_reg;
  reg [PIECE_W-1:0] write_record_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg      <= 1'b0;
      write_head_reg <= 1'b0;
    end else begin
      write_reg      <= closing && owned_reg;
      write_head_reg <= closing && head_open_reg;
    end
  end

  always @(posedge clk) begin
    write_id_reg <= owner_reg;
    write_record_reg <= {
      close_boundary,
      before_reg,
      before_gap_reg,
      step_after,
      1'b0,
      bin_reg,
      max_reg,
      left_reg,
      before_reg ? outer_reg : close_right
    };
  end

  wire written_after = write_record_reg[F_AFTER];
  wire [PIECE_W-1:0] record = {
    write_record_reg[F_CLOSE:F_AFTER],
    written_after && in_valid && in_owned,
    write_record_reg[F_AFTER_GAP-1:2*PW],
    written_after ? in_power : write_record_reg[2*PW-1:PW],
    write_record_reg[PW-1:0]
  };

  always @(posedge clk) begin
    if (write_head_reg) begin
      head_reg <= record;
    end
  end

  // the quarter's first boundary, when a first bin, and the bins before it
  reg lead_valid_reg;
  reg lead_edge_reg;
  reg lead_left_edge_reg;
  reg lead_ahead_reg;
  reg [`IPR_PROF_BIN_W-1:0] lead_bin_reg;
  reg [PW-1:0] lead_centre_reg;
  reg [PW-1:0] lead_left_reg;

  always @(posedge clk) begin
    if (in_valid && in_first) begin
      lead_valid_reg <= in_owned;
      lead_edge_reg  <= 1'b1;
      lead_bin_reg   <= in_bin;
    end else if (lead) begin
      lead_valid_reg     <= 1'b1;
      lead_edge_reg      <= 1'b0;
      lead_left_edge_reg <= prev_first_reg;
      lead_ahead_reg     <= ahead;
      lead_bin_reg       <= in_bin;
      lead_centre_reg    <= prev_reg;
      lead_left_reg      <= prev2_reg;
    end
  end

  assign piece_wr_en       = write_reg;
  assign piece_wr_id       = write_id_reg;
  assign piece_wr_data     = record;
  assign head              = head_reg;
  assign head_at_boundary  = head_boundary_reg;
  assign head_owned        = head_owned_reg;
  assign first_power       = first_reg;
  assign second_power      = second_reg;
  assign second_owned      = second_owned_reg;
  assign last_power        = prev_reg;
  assign second_last_power = prev2_reg;
  assign last_boundary     = prev_boundary_reg;
  assign tail_owned        = owned_reg;
  assign tail_plain        = plain_reg;
  assign lead_valid        = lead_valid_reg;
  assign lead_edge         = lead_edge_reg;
  assign lead_left_edge    = lead_left_edge_reg;
  assign lead_ahead        = lead_ahead_reg;
  assign lead_bin          = lead_bin_reg;
  assign lead_centre       = lead_centre_reg;
  assign lead_left         = lead_left_reg;

endmodule
