`include "ipr_defs.vh"

module ipr_ing_stream (
    input wire clk,
    input wire rst_n,

    // stream input
    input wire [`IPR_IQ_W-1:0] in_data,
    input wire                 in_first,
    input wire                 in_write,

    // time base
    input wire locked,
    input wire round,
    input wire slot_start,

    // sample of the round, valid from the cycle after the round starts
    output wire [`IPR_IQ_W-1:0] smp_data,
    output reg                  smp_bad,
    output reg                  ev_err,
    output reg                  ev_slip
);

  localparam IQ_W = `IPR_IQ_W;
  localparam DEPTH = 32;
  localparam PTR_W = 6;
  localparam [PTR_W-1:0] FILL_MIN = 6'd4;
  localparam [PTR_W-1:0] FILL_MAX = 6'd28;
  localparam [PTR_W-1:0] FILL_FULL = 6'd32;

  localparam [1:0] ST_FLUSH = 2'd0;
  localparam [1:0] ST_SYNC = 2'd1;
  localparam [1:0] ST_GOOD = 2'd2;

  reg  [      1:0] state_reg;
  reg  [      1:0] state_next;
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [DEPTH-1:0] first_reg;
  reg              round_pop;
  reg              flush_pop;
  reg              late_skip;
  reg              bad_next;
  reg              err_next;
  reg              slip_next;

  wire [ IQ_W-1:0] ram_data;
  wire [PTR_W-1:0] fill = wr_ptr_reg - rd_ptr_reg;
  wire             empty = (fill == {PTR_W{1'b0}});
  wire             full = (fill == FILL_FULL);
  wire             write = in_write & ~full;
  wire             head_first = first_reg[rd_ptr_reg[4:0]];
  wire             fill_bad = (fill < FILL_MIN) | (fill > FILL_MAX);
  wire             aligned = (state_reg == ST_GOOD) | ((state_reg == ST_SYNC) & slot_start);

  // oldest flagged sample, searched from the read pointer on
  reg  [DEPTH-1:0] ahead_first;
  reg  [      4:0] ahead_pos;
  reg  [      4:0] wrap_pos;
  reg              found_reg;
  reg  [      4:0] found_pos_reg;
  reg  [PTR_W-1:0] found_ptr_reg;
  reg              newest_first_reg;
  reg  [      4:0] newest_pos_reg;
  integer          j;

  // The search runs one clock ahead of the round on the flags held then, and
  // a sample written in that clock is taken from its own register. Nothing
  // leaves the buffer in between, because the good state reads only at rounds.
  always @(*) begin
    ahead_first = first_reg & ({DEPTH{1'b1}} << rd_ptr_reg[4:0]);
    ahead_pos = 5'd0;
    wrap_pos = 5'd0;
    for (j = DEPTH - 1; j >= 0; j = j - 1) begin
      if (ahead_first[j]) begin
        ahead_pos = j[4:0];
      end
      if (first_reg[j]) begin
        wrap_pos = j[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      found_reg        <= 1'b0;
      found_pos_reg    <= 5'd0;
      found_ptr_reg    <= {PTR_W{1'b0}};
      newest_first_reg <= 1'b0;
      newest_pos_reg   <= 5'd0;
    end else begin
      found_reg        <= |first_reg;
      newest_first_reg <= write & in_first;
      newest_pos_reg   <= wr_ptr_reg[4:0];
      if (|ahead_first) begin
        found_pos_reg <= ahead_pos;
        found_ptr_reg <= {rd_ptr_reg[5], ahead_pos} + 1'b1;
      end else begin
        found_pos_reg <= wrap_pos;
        found_ptr_reg <= {~rd_ptr_reg[5], wrap_pos} + 1'b1;
      end
    end
  end

  wire             late_hit = found_reg | newest_first_reg;
  wire [      4:0] late_pos = found_reg ? found_pos_reg : newest_pos_reg;
  wire [PTR_W-1:0] late_ptr = found_reg ? found_ptr_reg : wr_ptr_reg;

  // round decisions
  always @(*) begin
    state_next = state_reg;
    round_pop  = 1'b0;
    flush_pop  = 1'b0;
    late_skip  = 1'b0;
    bad_next   = smp_bad;
    err_next   = 1'b0;
    slip_next  = 1'b0;

    if (locked & round & aligned) begin
      bad_next = 1'b1;
      if (fill_bad) begin
        state_next = ST_FLUSH;
        err_next   = 1'b1;
      end else if (head_first == slot_start) begin
        state_next = ST_GOOD;
        round_pop  = 1'b1;
        bad_next   = 1'b0;
      end else begin
        slip_next = 1'b1;
        if (head_first) begin
          state_next = ST_SYNC;
        end else if (late_hit) begin
          // the late sample 0 and all ahead of it leave in this round,
          // whose lane stays damaged
          state_next = ST_GOOD;
          late_skip  = 1'b1;
        end else begin
          state_next = ST_FLUSH;
        end
      end
    end else begin
      if (round) begin
        bad_next = 1'b1;
      end
      if (!locked & (state_reg == ST_GOOD)) begin
        state_next = ST_FLUSH;
      end

      // a first-of-slot sample held past the buffer's headroom cannot be
      // aligned any more, so it is dropped and the next one is awaited
      if ((state_reg == ST_SYNC) & (fill > FILL_MAX)) begin
        state_next = ST_FLUSH;
        flush_pop  = 1'b1;
      end
      if ((state_reg == ST_FLUSH) & ~empty) begin
        if (head_first) begin
          state_next = ST_SYNC;
        end else begin
          flush_pop = 1'b1;
        end
      end
      if (locked & (state_reg == ST_GOOD) & in_write & full) begin
        state_next = ST_FLUSH;
        err_next   = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_FLUSH;
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      smp_bad    <= 1'b1;
      ev_err     <= 1'b0;
      ev_slip    <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (late_skip) begin
        rd_ptr_reg <= late_ptr;
      end else if (round_pop | flush_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      smp_bad <= bad_next;
      ev_err  <= err_next;
      ev_slip <= slip_next;
    end
  end

  // flags are cleared as their samples leave, so that only held ones are searched
  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= {DEPTH{1'b0}};
    end else begin
      if (write) begin
        first_reg[wr_ptr_reg[4:0]] <= in_first;
      end
      if (round_pop | flush_pop) begin
        first_reg[rd_ptr_reg[4:0]] <= 1'b0;
      end
      if (late_skip) begin
        first_reg[late_pos] <= 1'b0;
      end
    end
  end

  ipr_ram_dp #(
      .DEPTH(DEPTH),
      .WIDTH(IQ_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(wr_ptr_reg[4:0]),
      .wr_data(in_data),
      .rd_en  (round_pop),
      .rd_addr(rd_ptr_reg[4:0]),
      .rd_data(ram_data)
  );

  assign smp_data = smp_bad ? {IQ_W{1'b0}} : ram_data;

endmodule
