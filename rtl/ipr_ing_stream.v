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

  // round decisions
  always @(*) begin
    state_next = state_reg;
    round_pop  = 1'b0;
    flush_pop  = 1'b0;
    bad_next   = smp_bad;
    err_next   = 1'b0;
    slip_next  = 1'b0;

    if (!locked) begin
      state_next = ST_FLUSH;
      flush_pop  = ~empty;
      if (round) begin
        bad_next = 1'b1;
      end
    end else if (round & aligned) begin
      bad_next = 1'b1;
      if (fill_bad) begin
        state_next = ST_FLUSH;
        err_next   = 1'b1;
      end else if (head_first != slot_start) begin
        slip_next  = 1'b1;
        state_next = head_first ? ST_SYNC : ST_FLUSH;
      end else begin
        state_next = ST_GOOD;
        round_pop  = 1'b1;
        bad_next   = 1'b0;
      end
    end else begin
      if (round) begin
        bad_next = 1'b1;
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
      if ((state_reg == ST_GOOD) & in_write & full) begin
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
      if (round_pop | flush_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      smp_bad <= bad_next;
      ev_err  <= err_next;
      ev_slip <= slip_next;
    end
  end

  always @(posedge clk) begin
    if (write) begin
      first_reg[wr_ptr_reg[4:0]] <= in_first;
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
