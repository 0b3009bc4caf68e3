module ipr_ram_line_chk #(
    parameter int LOG2H = 5,
    parameter int WIDTH = 152
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic [LOG2H-1:0] position,
    input logic [WIDTH-1:0] wr_data,
    input logic [WIDTH-1:0] rd_data,
    input logic fetched
);

  localparam int H = 1 << LOG2H;

  int failures = 0;

  // The stage's position pipeline is not reset, so positions are checked
  // from the fourth step in a row on.
  logic started = 1'b0;
  int steps = 0;
  logic [LOG2H-1:0] last_position;
  wire steps_on = advance === 1'b1 && position == last_position + 1'b1;

  always @(posedge clk) begin
    if (advance === 1'b1) begin
      steps <= steps_on ? steps + 1 : 0;
      if (steps >= 4) started <= 1'b1;
      last_position <= position;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  position_steps :
  assert property (advance && started |-> position == last_position + 1'b1 || position == '0)
  else begin
    failures++;
    $error("position_steps: %0d after %0d", position, last_position);
  end

  fetched_reset :
  assert property (!rst_n |=> !fetched)
  else begin
    failures++;
    $error("fetched_reset: fetch flag set in the clock after a reset");
  end

  // scoreboard
  // Words written since the last restart are known, and word a + 1 must be
  // on rd_data after the advance of position a. An advance during a reset is
  // not taken, so a reset leaves no word known.
  logic [WIDTH-1:0] shadow[H];
  bit known[H];
  logic exp_valid = 1'b0;
  logic exp_known;
  logic [WIDTH-1:0] exp_word;
  logic [LOG2H-1:0] exp_position;

  initial for (int i = 0; i < H; i++) known[i] = 0;

  always @(posedge clk) begin
    if (exp_valid && exp_known) begin
      line_returns_word :
      assert (rd_data === exp_word)
      else begin
        failures++;
        $error("line_returns_word: position %0d read %h, expected %h", exp_position, rd_data,
               exp_word);
      end
    end

    if (rst_n !== 1'b1) begin
      for (int i = 0; i < H; i++) known[i] = 0;
      exp_valid = 1'b0;
    end else if (advance === 1'b1) begin
      // a restart or a jump leaves no word known
      if (!steps_on) begin
        for (int i = 0; i < H; i++) known[i] = 0;
      end
      exp_valid = 1'b1;
      exp_position = position + 1'b1;
      exp_known = known[exp_position];
      exp_word = shadow[exp_position];
      shadow[position] = wr_data;
      known[position] = 1;
    end
  end

endmodule

bind ipr_ram_line ipr_ram_line_chk #(
    .LOG2H(LOG2H),
    .WIDTH(WIDTH)
) u_ram_line_chk (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .position(position),
    .wr_data(wr_data),
    .rd_data(rd_data),
    .fetched(fetched_reg)
);
