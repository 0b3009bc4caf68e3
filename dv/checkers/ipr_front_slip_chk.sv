module ipr_front_slip_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] ing_slip,
    input logic [ 7:0] good_reg,
    input logic [ 7:0] lane_hit,
    input logic [ 7:0] capture,
    input logic [ 7:0] slip_seen_reg,
    input logic [ 7:0] slip_req_reg,
    input logic [ 7:0] pick_stream,
    input logic [31:0] ing_time,
    input logic [31:0] check_time_reg [8],
    input logic [31:0] slip_time_reg  [8],
    input logic [31:0] slip_start_reg [8],
    input logic        cmp_valid_reg,
    input logic [ 7:0] cmp_stream_reg,
    input logic [31:0] cmp_time_reg,
    input logic [31:0] cmp_start_reg,
    input logic [15:0] entry_valid_reg,
    input logic [15:0] entry_open_reg,
    input logic [15:0] pending_reg,
    input logic        port_busy,
    input logic        chk_valid_reg
);

  // at most one window is open
  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_open_reg));

  a_open_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_open_reg & ~entry_valid_reg) == 0);

  a_pending_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_reg & ~entry_valid_reg) == 0);

  // A late slip leaves its own round damaged and the stream good, so an early
  // slip may follow it in the next round. Any other slip comes from a good round.
  logic [7:0] slipped_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) slipped_reg <= '0;
    else slipped_reg <= (slipped_reg & ~lane_hit) | capture;
  end

  a_slip_from_good :
  assert property (@(posedge clk) disable iff (!rst_n) (capture & ~good_reg & ~slipped_reg) == 0);

  // Streams 6 and 7 have their lane in the last clock of a round, so the
  // pulse of the next round can arrive in the clock of their capture.
  a_slip_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_slip & slip_seen_reg & ~capture) == 0);

  // A slip taken while the stream's previous one waits is merged into it,
  // which marks the same windows only if the two intervals meet.
  genvar m;
  generate
    for (m = 0; m < 8; m++) begin : g_merge
      logic [31:0] start;
      logic signed [31:0] from_older;
      logic signed [31:0] from_time;
      assign start = good_reg[m] ? check_time_reg[m] : ing_time;
      assign from_older = start - slip_start_reg[m];
      assign from_time = start - slip_time_reg[m];

      a_merge_meets :
      assert property (@(posedge clk) disable iff (!rst_n)
          capture[m] && slip_req_reg[m] && !pick_stream[m] |-> from_older >= 0 && from_time <= 1);
    end
  endgenerate

  // A request is dated in its first clock. One that goes on past a clock
  // without a pick keeps its date, also when a new slip joins it.
  logic [31:0] clock_count;
  logic [ 7:0] carried_reg;
  logic [ 7:0] fresh;
  logic [31:0] born_reg [8];
  logic [31:0] born     [8];
  logic [ 7:0] passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= '0;
      carried_reg <= '0;
    end else begin
      clock_count <= clock_count + 1;
      carried_reg <= slip_req_reg & ~pick_stream;
    end
  end

  assign fresh = slip_req_reg & ~carried_reg;

  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) if (fresh[k]) born_reg[k] <= clock_count;
  end

  always_comb begin
    for (int k = 0; k < 8; k++) born[k] = fresh[k] ? clock_count : born_reg[k];
    for (int k = 0; k < 8; k++) begin
      passed[k] = 1'b0;
      for (int j = 0; j < 8; j++) begin
        if (j != k && slip_req_reg[j] && (born[j] < born[k] || (born[j] == born[k] && j < k)))
          passed[k] = 1'b1;
      end
    end
  end

  // compares go oldest request first, the lower stream first within a clock
  genvar o;
  generate
    for (o = 0; o < 8; o++) begin : g_order
      a_slip_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_stream[o] |-> slip_req_reg[o] && !passed[o] && $onehot(pick_stream));
    end
  endgenerate

  // compared intervals run forward
  logic signed [31:0] cmp_span;
  assign cmp_span = cmp_time_reg - cmp_start_reg;

  a_cmp_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid_reg |-> cmp_span >= 0);

  // the header port is left to the arm read
  a_port_yield :
  assert property (@(posedge clk) disable iff (!rst_n) port_busy |=> !chk_valid_reg);

  // Every slip is compared within eight clocks and every mark leaves within
  // 48. A slip taken in the clock that compares its stream's request makes a
  // new request, so the flag can stay set across two requests, and each
  // request is followed to its compare instead.
  genvar s, e;
  generate
    for (s = 0; s < 8; s++) begin : g_stream
      a_slip_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          slip_req_reg[s] |-> ##[1:8] cmp_valid_reg && cmp_stream_reg[s]);

      a_slip_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_stream[s] && !capture[s] |=> !slip_req_reg[s]);
    end
    for (e = 0; e < 16; e++) begin : g_entry
      a_mark_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending_reg[e] |-> ##[1:48] !pending_reg[e]);
    end
  endgenerate

endmodule

module ipr_front_bx_mark_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       arm_fire,
    input logic [3:0] arm_tag,
    input logic [3:0] ctx_rd_tag,
    input logic       bad_set,
    input logic [3:0] bad_tag,
    input logic       damage_mark,
    input logic       slip_mark,
    input logic [3:0] slip_tag,
    input logic [3:0] occ_tag_reg
);

  a_arm_read :
  assert property (@(posedge clk) disable iff (!rst_n) arm_fire |-> ctx_rd_tag == arm_tag);

  // a slip mark leaves unless a damage mark takes the cycle
  a_slip_mark_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      slip_mark && !damage_mark |=> bad_set && bad_tag == $past(
      slip_tag
  ));

  a_damage_first :
  assert property (@(posedge clk) disable iff (!rst_n) damage_mark |=> bad_set && bad_tag == $past(
      occ_tag_reg
  ));

endmodule

bind ipr_bx_slip ipr_front_slip_chk u_front_slip_chk (.*);
bind ipr_band_extract ipr_front_bx_mark_chk u_front_bx_mark_chk (.*);
