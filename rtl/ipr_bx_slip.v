`include "ipr_defs.vh"

module ipr_bx_slip (
    input wire clk,
    input wire rst_n,

    // ingest lanes and slips
    input wire                    ing_valid,
    input wire [`IPR_PHASE_W-1:0] ing_phase,
    input wire [  `IPR_NLANE-1:0] ing_bad,
    input wire [ `IPR_TIME_W-1:0] ing_time,
    input wire [`IPR_NSTREAM-1:0] ing_slip,

    // windows of the front occasion
    input wire                    open_valid,
    input wire [  `IPR_TAG_W-1:0] open_tag,
    input wire [`IPR_NSTREAM-1:0] open_mask,
    input wire [ `IPR_TIME_W-1:0] open_time,
    input wire                    close_valid,
    input wire [  `IPR_TAG_W-1:0] close_tag,

    // context check and marks
    input  wire                   port_busy,
    output wire [ `IPR_TAG_W-1:0] rd_tag,
    input  wire [`IPR_TIME_W-1:0] rd_arm_time,
    output wire                   mark_valid,
    output wire [ `IPR_TAG_W-1:0] mark_tag,
    input  wire                   mark_block,
    output wire                   idle
);

  localparam NS = `IPR_NSTREAM;
  localparam NC = `IPR_NCTX;
  localparam TW = `IPR_TAG_W;
  localparam TIME_W = `IPR_TIME_W;
  localparam SID_W = 3;
  localparam POS_W = 16;
  localparam [POS_W-1:0] SLOT_LAST = `IPR_SLOT_SAMPLES - 1;

  // A closed window is dropped at the third age tick after it closed, at
  // least 131,072 rounds later. No slip can reach back that far, and every
  // time kept stays well inside the signed range of a count difference.
  localparam TICK_W = 16;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_LAST = 2'd2;

  integer e;
  integer k;

  // stream checks
  reg [NS-1:0] good_reg;
  reg [NS-1:0] late_reg;
  reg [POS_W-1:0] since_reg[0:NS-1];
  reg [TIME_W-1:0] check_time_reg[0:NS-1];

  // slips waiting for their compare
  reg [NS-1:0] slip_seen_reg;
  reg [NS-1:0] slip_req_reg;
  reg [TIME_W-1:0] slip_time_reg[0:NS-1];
  reg [TIME_W-1:0] slip_start_reg[0:NS-1];

  // request order, oldest first
  reg [SID_W-1:0] order_reg[0:NS-1];
  reg [SID_W:0] order_count_reg;

  // compare stage
  reg cmp_valid_reg;
  reg [NS-1:0] cmp_stream_reg;
  reg [TIME_W-1:0] cmp_time_reg;
  reg [TIME_W-1:0] cmp_start_reg;

  // window table, one entry per tag
  reg [NC-1:0] entry_valid_reg;
  reg [NC-1:0] entry_open_reg;
  reg [NS-1:0] entry_mask_reg[0:NC-1];
  reg [TIME_W-1:0] entry_arm_reg[0:NC-1];
  reg [TIME_W-1:0] entry_end_reg[0:NC-1];
  reg [AGE_W-1:0] entry_age_reg[0:NC-1];
  reg [TIME_W-1:0] round_time_reg;
  reg [TICK_W-1:0] tick_count_reg;

  // marks
  reg [NC-1:0] pending_reg;
  reg [NC-1:0] pending_next;
  reg chk_valid_reg;
  reg [TW-1:0] chk_tag_reg;

  reg [NS-1:0] lane_hit;
  reg [NS-1:0] lane_bad;
  reg [NS-1:0] capture;
  reg [NS-1:0] slip_req_next;
  reg [NS-1:0] slip_new;
  reg push_even;
  reg push_odd;
  reg pick_valid;
  reg [NS-1:0] pick_stream;
  reg [SID_W-1:0] pick_sid;
  reg [SID_W:0] order_even;
  reg [SID_W:0] order_odd;
  reg [SID_W:0] order_count_next;
  reg [SID_W-1:0] order_next[0:NS-1];
  reg [NC-1:0] match;
  reg [NC-1:0] pick_onehot;
  reg [TW-1:0] pick_tag;
  reg [NC-1:0] open_onehot;
  reg [TIME_W-1:0] after_arm;
  reg [TIME_W-1:0] after_start;

  wire round_lane = ing_valid & (ing_phase == 2'd0);
  wire tick = round_lane & (&tick_count_reg);
  wire drain = |pending_reg & ~port_busy;
  wire pick_reopened = open_valid & (open_tag == pick_tag);
  wire chk_reopened = open_valid & (open_tag == chk_tag_reg);

  // lanes of each stream
  always @(*) begin
    for (k = 0; k < NS; k = k + 1) begin
      lane_hit[k] = ing_valid & (ing_phase == k[2:1]);
      lane_bad[k] = ing_bad[k%2];
      capture[k]  = lane_hit[k] & slip_seen_reg[k];
    end
  end

  // last good first-of-slot check of every stream
  always @(posedge clk) begin
    if (!rst_n) begin
      good_reg <= {NS{1'b0}};
      late_reg <= {NS{1'b0}};
    end else begin
      for (k = 0; k < NS; k = k + 1) begin
        if (lane_hit[k]) begin
          good_reg[k] <= ~lane_bad[k];
          late_reg[k] <= capture[k] & good_reg[k] & (since_reg[k] == SLOT_LAST);
        end
      end
    end
  end

  // A stream turns good at a first-of-slot check, or in the round after a
  // late slip at its slot start. The late case takes the slip round as the
  // check and counts the round after it, which keeps later checks on slot
  // starts. An early slip one round before a slot start is one count short
  // and is not taken for a late one.
  always @(posedge clk) begin
    for (k = 0; k < NS; k = k + 1) begin
      if (lane_hit[k] & ~lane_bad[k]) begin
        if (~good_reg[k] & late_reg[k]) begin
          check_time_reg[k] <= slip_time_reg[k];
          since_reg[k] <= {{POS_W - 1{1'b0}}, 1'b1};
        end else if (~good_reg[k] | (since_reg[k] == SLOT_LAST)) begin
          check_time_reg[k] <= ing_time;
          since_reg[k] <= {POS_W{1'b0}};
        end else begin
          since_reg[k] <= since_reg[k] + 1'b1;
        end
      end
    end
  end

  // A slip pulse comes one clock ahead of the round it belongs to, so it
  // is taken with the stream's own lane of that round. A slip taken in the
  // clock that compares its stream's request makes a new request.
  always @(*) begin
    pick_valid = order_count_reg != {SID_W + 1{1'b0}};
    pick_sid = order_reg[0];
    pick_stream = {NS{1'b0}};
    pick_stream[pick_sid] = pick_valid;
    slip_new = capture & (~slip_req_reg | pick_stream);
    slip_req_next = (slip_req_reg & ~pick_stream) | capture;
  end

  // Only the stream pair of one lane is taken in a clock, and its lower
  // stream is queued first.
  always @(*) begin
    push_even = 1'b0;
    push_odd  = 1'b0;
    for (k = 0; k < NS; k = k + 2) begin
      push_even = push_even | slip_new[k];
      push_odd  = push_odd | slip_new[k+1];
    end
    order_even = order_count_reg - {{SID_W{1'b0}}, pick_valid};
    order_odd = order_even + {{SID_W{1'b0}}, push_even};
    order_count_next = order_odd + {{SID_W{1'b0}}, push_odd};
    for (k = 0; k < NS - 1; k = k + 1) begin
      order_next[k] = pick_valid ? order_reg[k+1] : order_reg[k];
    end
    order_next[NS-1] = order_reg[NS-1];
    for (k = 0; k < NS; k = k + 1) begin
      if (push_even & (order_even == k[SID_W:0])) begin
        order_next[k] = {ing_phase, 1'b0};
      end else if (push_odd & (order_odd == k[SID_W:0])) begin
        order_next[k] = {ing_phase, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slip_seen_reg   <= {NS{1'b0}};
      slip_req_reg    <= {NS{1'b0}};
      order_count_reg <= {SID_W + 1{1'b0}};
      cmp_valid_reg   <= 1'b0;
    end else begin
      slip_seen_reg   <= (slip_seen_reg & ~capture) | ing_slip;
      slip_req_reg    <= slip_req_next;
      order_count_reg <= order_count_next;
      cmp_valid_reg   <= pick_valid;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NS; k = k + 1) begin
      order_reg[k] <= order_next[k];
    end
  end

  // The interval start is taken at the capture, because the check round of
  // a late slip moves in the next round, before a busy queue reaches it. A
  // slip taken while the stream's previous one still waits begins no later
  // than the round after it, so the request keeps its place and the older
  // start and covers both.
  always @(posedge clk) begin
    for (k = 0; k < NS; k = k + 1) begin
      if (capture[k]) begin
        slip_time_reg[k] <= ing_time;
      end
      if (slip_new[k]) begin
        slip_start_reg[k] <= good_reg[k] ? check_time_reg[k] : ing_time;
      end
    end
    cmp_stream_reg <= pick_stream;
    cmp_time_reg   <= slip_time_reg[pick_sid];
    cmp_start_reg  <= slip_start_reg[pick_sid];
  end

  // all windows against one slip
  always @(*) begin
    for (e = 0; e < NC; e = e + 1) begin
      after_arm = cmp_time_reg - entry_arm_reg[e];
      after_start = entry_end_reg[e] - cmp_start_reg;
      match[e] = cmp_valid_reg & entry_valid_reg[e] & (|(entry_mask_reg[e] & cmp_stream_reg)) &
          ~after_arm[TIME_W-1] & (entry_open_reg[e] | ~after_start[TIME_W-1]);
    end
  end

  // window table
  always @(*) begin
    for (e = 0; e < NC; e = e + 1) begin
      open_onehot[e] = open_valid & (open_tag == e[TW-1:0]);
    end
  end

  always @(posedge clk) begin
    if (round_lane) begin
      round_time_reg <= ing_time;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {NC{1'b0}};
      entry_open_reg  <= {NC{1'b0}};
      tick_count_reg  <= {TICK_W{1'b0}};
    end else begin
      if (round_lane) begin
        tick_count_reg <= tick_count_reg + 1'b1;
      end
      for (e = 0; e < NC; e = e + 1) begin
        if (open_onehot[e]) begin
          entry_valid_reg[e] <= 1'b1;
          entry_open_reg[e]  <= 1'b1;
        end else if (close_valid & (close_tag == e[TW-1:0])) begin
          entry_open_reg[e] <= 1'b0;
        end else if (tick & ~entry_open_reg[e] & (entry_age_reg[e] == AGE_LAST)) begin
          entry_valid_reg[e] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NC; e = e + 1) begin
      if (open_onehot[e]) begin
        entry_mask_reg[e] <= open_mask;
        entry_arm_reg[e]  <= open_time;
        entry_age_reg[e]  <= {AGE_W{1'b0}};
      end else if (close_valid & (close_tag == e[TW-1:0])) begin
        entry_end_reg[e] <= round_time_reg;
        entry_age_reg[e] <= {AGE_W{1'b0}};
      end else if (tick & ~entry_open_reg[e] & (entry_age_reg[e] != AGE_LAST)) begin
        entry_age_reg[e] <= entry_age_reg[e] + 1'b1;
      end
    end
  end

  // Every match is read back from the context table before it is marked.
  // A tag whose context was freed and taken by a new descriptor holds
  // another arm time, and its mark is dropped.
  always @(*) begin
    pick_onehot = {NC{1'b0}};
    pick_tag = {TW{1'b0}};
    for (e = NC - 1; e >= 0; e = e - 1) begin
      if (pending_reg[e]) begin
        pick_onehot = {NC{1'b0}};
        pick_onehot[e] = drain;
        pick_tag = e[TW-1:0];
      end
    end
  end

  assign rd_tag = pick_tag;
  assign mark_tag = chk_tag_reg;
  assign mark_valid = chk_valid_reg & ~chk_reopened & entry_valid_reg[chk_tag_reg] &
      (rd_arm_time == entry_arm_reg[chk_tag_reg]);

  // a mark refused in favour of a damage mark goes back in the queue
  always @(*) begin
    pending_next = pending_reg & ~pick_onehot;
    pending_next = pending_next | match;
    if (mark_valid & mark_block) begin
      pending_next[chk_tag_reg] = 1'b1;
    end
    pending_next = pending_next & ~open_onehot;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= {NC{1'b0}};
      chk_valid_reg <= 1'b0;
    end else begin
      pending_reg   <= pending_next;
      chk_valid_reg <= drain & ~pick_reopened;
    end
  end

  always @(posedge clk) begin
    chk_tag_reg <= pick_tag;
  end

  assign idle = ~(|slip_seen_reg | |slip_req_reg | cmp_valid_reg | |pending_reg | chk_valid_reg);

endmodule
