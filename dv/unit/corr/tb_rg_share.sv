`include "ipr_defs.vh"

// Both requesters ask at random, often at once, and the generator model keeps
// up to three sequences in flight, so that the owner queue is exercised far
// beyond the traffic of the chip.
module tb_rg_share;

  localparam int TW = `IPR_TAG_W;
  localparam int SEQUENCES = 400;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                     req_valid    [2];
  wire                      req_ready    [2];
  logic [           TW-1:0] req_tag      [2];
  logic [              5:0] req_root     [2];
  logic [              1:0] req_lcode    [2];
  wire                      beat_valid   [2];
  logic                     beat_ready   [2];
  wire  [8*`IPR_ROOT_W-1:0] beat_data    [2];
  wire                      beat_last    [2];

  wire                      rg_req_valid;
  logic                     rg_req_ready;
  wire  [           TW-1:0] rg_req_tag;
  wire  [              5:0] rg_req_root;
  wire  [              1:0] rg_req_lcode;
  logic                     rg_valid;
  wire                      rg_ready;
  logic [8*`IPR_ROOT_W-1:0] rg_data;
  logic                     rg_last;

  ipr_rg_share dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cr_req_valid(req_valid[0]),
      .cr_req_ready(req_ready[0]),
      .cr_req_tag  (req_tag[0]),
      .cr_req_root (req_root[0]),
      .cr_req_lcode(req_lcode[0]),
      .cr_valid    (beat_valid[0]),
      .cr_ready    (beat_ready[0]),
      .cr_data     (beat_data[0]),
      .cr_last     (beat_last[0]),
      .cx_req_valid(req_valid[1]),
      .cx_req_ready(req_ready[1]),
      .cx_req_tag  (req_tag[1]),
      .cx_req_root (req_root[1]),
      .cx_req_lcode(req_lcode[1]),
      .cx_valid    (beat_valid[1]),
      .cx_ready    (beat_ready[1]),
      .cx_data     (beat_data[1]),
      .cx_last     (beat_last[1]),
      .rg_req_valid(rg_req_valid),
      .rg_req_ready(rg_req_ready),
      .rg_req_tag  (rg_req_tag),
      .rg_req_root (rg_req_root),
      .rg_req_lcode(rg_req_lcode),
      .rg_valid    (rg_valid),
      .rg_ready    (rg_ready),
      .rg_data     (rg_data),
      .rg_last     (rg_last)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 10) $error("%s", what);
    end
  endfunction

  // short sequences keep the run brief; the length follows the code
  function automatic int beats_of(input int lcode);
    return 3 + 2 * lcode;
  endfunction

  // a beat names its sequence and its number
  function automatic logic [8*`IPR_ROOT_W-1:0] beat_word(input int side, input int id,
                                                         input int beat);
    return {96'd0, 8'(side), 16'(id), 8'(beat)};
  endfunction

  // requesters
  typedef struct {
    int id;
    int lcode;
  } open_t;

  open_t asked[2][$];
  int issued[2];
  int received[2];
  int beat_no[2];

  for (genvar side = 0; side < 2; side++) begin : g_side
    always @(posedge clk) begin
      if (!rst_n) begin
        req_valid[side]  <= 1'b0;
        beat_ready[side] <= 1'b0;
        issued[side]   = 0;
        received[side] = 0;
        beat_no[side]  = 0;
        asked[side].delete();
      end else begin
        if (req_valid[side] && req_ready[side]) begin
          open_t o;
          o.id = issued[side];
          o.lcode = req_lcode[side];
          asked[side].push_back(o);
          issued[side]++;
        end
        if (beat_valid[side] && beat_ready[side]) begin
          check(asked[side].size() != 0, $sformatf("requester %0d: beat without a request", side));
          if (asked[side].size() != 0) begin
            open_t o;
            o = asked[side][0];
            check(beat_data[side] == beat_word(side, o.id, beat_no[side]), $sformatf(
                  "requester %0d sequence %0d beat %0d: %h",
                  side,
                  o.id,
                  beat_no[side],
                  beat_data[side]
                  ));
            check(beat_last[side] == (beat_no[side] == beats_of(o.lcode) - 1), $sformatf(
                  "requester %0d sequence %0d: last flag", side, o.id));
            beat_no[side]++;
            if (beat_no[side] == beats_of(o.lcode)) begin
              void'(asked[side].pop_front());
              beat_no[side] = 0;
              received[side]++;
            end
          end
        end
        if (!(req_valid[side] && !req_ready[side])) begin
          req_valid[side] <= (issued[side] + (req_valid[side] && req_ready[side]) < SEQUENCES)
              && ($urandom_range(
              99
          ) < 40);
          req_tag[side] <= TW'($urandom);
          req_root[side] <= 6'($urandom);
          req_lcode[side] <= 2'($urandom);
        end
        beat_ready[side] <= ($urandom_range(99) < 75);
      end
    end
  end

  // generator model: up to three sequences accepted ahead of their beats
  typedef struct {
    int side;
    int id;
    int lcode;
    logic [TW-1:0] tag;
    logic [5:0] root;
  } job_t;

  job_t jobs[$];
  int next_id[2];
  int out_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs.delete();
      next_id[0] = 0;
      next_id[1] = 0;
      out_beat   = 0;
      rg_req_ready <= 1'b0;
      rg_valid <= 1'b0;
    end else begin
      if (rg_req_valid && rg_req_ready) begin
        job_t j;
        // the side is told by the requester whose request was taken
        j.side = req_valid[1] && req_ready[1];
        check((req_valid[0] && req_ready[0]) != (req_valid[1] && req_ready[1]),
              "one requester per taken request");
        check(
            rg_req_tag == req_tag[j.side] && rg_req_root == req_root[j.side]
              && rg_req_lcode == req_lcode[j.side],
            "request fields of its requester");
        j.id = next_id[j.side]++;
        j.lcode = rg_req_lcode;
        jobs.push_back(j);
      end
      if (rg_valid && rg_ready) begin
        out_beat++;
        if (rg_last) begin
          void'(jobs.pop_front());
          out_beat = 0;
        end
      end
      rg_req_ready <= (jobs.size() + (rg_req_valid && rg_req_ready) < 3) && ($urandom_range(
          99
      ) < 60);
      if (!(rg_valid && !rg_ready)) begin
        if (jobs.size() != 0 && !(rg_valid && rg_ready && rg_last && jobs.size() == 0)
            && $urandom_range(
                99
            ) < 70) begin
          rg_valid <= 1'b1;
          rg_data  <= beat_word(jobs[0].side, jobs[0].id, out_beat);
          rg_last  <= (out_beat == beats_of(jobs[0].lcode) - 1);
        end else begin
          rg_valid <= 1'b0;
        end
      end
    end
  end

  longint cycles = 0;
  int both_waiting = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (req_valid[0] && req_valid[1]) both_waiting++;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d and %0d sequences received", received[0], received[1]);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (received[0] == SEQUENCES && received[1] == SEQUENCES);
    repeat (20) @(negedge clk);
    check(both_waiting > 100, $sformatf("requests met in only %0d clocks", both_waiting));
    $display("%0d checks, %0d errors, %0d clocks with both requesting", checks, errors,
             both_waiting);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
