`timescale 1ns / 1ps
`include "ipr_defs.vh"

// MODE 0: back-pressure, latency and soft stop; 1: directed halt and flush
// cases, then read errors, queue resets and resets in mid-burst
module tb_desc_fetch #(
    parameter int MODE = 0
);

  localparam int DW = `IPR_AXI_DW;
  localparam int BEATS = `IPR_DESC_BEATS;
  localparam int CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  wire [3:0] arid;
  wire [39:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arlock;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire [3:0] arqos;
  wire arvalid;
  logic arready;
  logic [DW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast, rvalid;
  wire rready;

  logic cfg_enable, cfg_qreset, soft_stop, desc_ready;
  logic [39:0] cfg_base;
  logic [ 3:0] cfg_size_log2;
  logic [15:0] cfg_prod;
  wire  [15:0] st_cons;
  wire st_halt, ev_desc_err, axi_idle, fetch_idle, desc_valid, desc_last;
  wire [DW-1:0] desc_data;
  wire [  15:0] desc_index;

  ipr_desc_fetch dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arqos  (arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (4'd0),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .cfg_enable   (cfg_enable),
      .cfg_base     (cfg_base),
      .cfg_size_log2(cfg_size_log2),
      .cfg_prod     (cfg_prod),
      .cfg_qreset   (cfg_qreset),
      .soft_stop    (soft_stop),
      .st_cons      (st_cons),
      .st_halt      (st_halt),
      .ev_desc_err  (ev_desc_err),
      .axi_idle     (axi_idle),
      .fetch_idle   (fetch_idle),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc_data    (desc_data),
      .desc_last    (desc_last),
      .desc_index   (desc_index)
  );

  int unsigned checks = 0, errors = 0;
  int unsigned n_desc = 0, n_err = 0, n_qreset = 0, n_stop = 0;

  task automatic check(input string what, input logic [127:0] got, input logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0h, expected %0h at %0t", what, got, want, $time);
    end
  endtask

  // descriptor contents as software wrote them: a function of index and beat
  int unsigned salt;
  function automatic logic [DW-1:0] content(input logic [15:0] index, input int beat);
    logic [DW-1:0] d;
    for (int k = 0; k < 4; k++)
    d[32*k+:32] = (salt ^ {index, 16'(beat)}) * (2 * k + 3) + 32'h9E37_79B9 * k;
    return d;
  endfunction

  // software view of the ring: the index held in every entry
  logic [15:0] entry_index[4096];
  logic [15:0] sw_prod;

  // read slave: accepted requests and their beats, oldest first
  typedef struct {
    logic [39:0] addr;
    int beat;
    int delay;
  } burst_t;
  burst_t bursts[$];
  int err_rate;

  // consumer state
  logic [15:0] last_index;
  logic have_last;
  logic [15:0] restart_index;
  logic restart_pending;
  int beat_in_desc;
  logic [15:0] cur_index;
  logic halted_seen;
  int qreset_wait;
  int stop_left;

  task automatic tb_reset();
    bursts.delete();
    sw_prod = 0;
    have_last = 0;
    restart_pending = 0;
    beat_in_desc = 0;
    halted_seen = 0;
    qreset_wait = 0;
    stop_left = 0;
  endtask

  logic directed = 1'b0;

  always @(posedge clk) begin
    if (directed) begin
      // driven by the directed cases
    end else if (!rst_n) begin
      tb_reset();
      arready <= 0;
      rvalid <= 0;
      cfg_qreset <= 0;
      soft_stop <= 0;
      desc_ready <= 0;
    end else begin
      if (axi_idle) begin
        check("axi idle, no burst", bursts.size(), 0);
        check("axi idle, no request", arvalid, 1'b0);
      end

      // request checks
      if (arvalid && arready) begin
        burst_t b;
        logic [39:0] off;
        check("arlen", arlen, 8'd43);
        check("arsize", arsize, 3'd4);
        check("arburst", arburst, 2'b01);
        check("arid", arid, 4'd0);
        check("arcache", arcache, 4'b0011);
        check("arprot", arprot, 3'd0);
        check("arlock", arlock, 1'b0);
        off = araddr - cfg_base;
        check("araddr alignment", araddr[9:0], 10'd0);
        check("araddr in ring", (off >> 10) < (40'd1 << cfg_size_log2), 1'b1);
        b.addr  = araddr;
        b.beat  = 0;
        b.delay = $urandom_range(0, (MODE == 0) ? 40 : 10);
        bursts.push_back(b);
        check("outstanding bursts", bursts.size() <= 2, 1'b1);
      end

      // read data
      if (rvalid && rready) begin
        bursts[0].beat++;
        if (bursts[0].beat == BEATS) void'(bursts.pop_front());
      end
      rvalid <= 0;
      if (bursts.size() > 0 && !(rvalid && !rready)) begin
        if (bursts[0].delay > 0) bursts[0].delay--;
        else if ($urandom_range(0, 3) != 0) begin
          int entry;
          entry = (bursts[0].addr - cfg_base) >> 10;
          rvalid <= 1;
          rdata <= content(entry_index[entry], bursts[0].beat);
          rlast <= (bursts[0].beat == BEATS - 1);
          rresp <= (err_rate > 0 && $urandom_range(
              0, err_rate
          ) == 0) ? 2'($urandom_range(
              2, 3
          )) : 2'b00;
        end
      end else if (rvalid && !rready) begin
        rvalid <= 1;
      end
      arready <= ($urandom_range(0, 2) != 0);

      // error event: the consumer index stays at the failed entry
      if (ev_desc_err) begin
        n_err++;
        halted_seen = 1;
        check("halt after error", st_halt, 1'b1);
        qreset_wait = $urandom_range(5, 200);
      end

      // descriptors to admission
      if (desc_valid && desc_ready) begin
        if (beat_in_desc == 0) begin
          cur_index = desc_index;
          if (restart_pending) begin
            check("index after queue reset", desc_index, restart_index);
            restart_pending = 0;
          end else if (have_last) begin
            check("index order", desc_index, last_index + 16'd1);
          end else begin
            check("first index", desc_index, 16'd0);
          end
          check("descriptor before consumer index", 16'(st_cons - desc_index - 1) < 16'h8000, 1'b1);
        end
        check("index held", desc_index, cur_index);
        check($sformatf("data of %0d beat %0d", cur_index, beat_in_desc), desc_data, content(
              cur_index, beat_in_desc));
        check("last", desc_last, beat_in_desc == BEATS - 1);
        beat_in_desc++;
        if (beat_in_desc == BEATS) begin
          beat_in_desc = 0;
          last_index = cur_index;
          have_last = 1;
          n_desc++;
        end
      end
      desc_ready <= ($urandom_range(0, 3) != 0);

      // A queue reset seen at this edge flushes every descriptor of which no
      // beat was taken up to this edge, so it is applied after the pops.
      if (cfg_qreset) begin
        n_qreset++;
        restart_index = cfg_prod;
        restart_pending = 1;
        halted_seen = 0;
      end

      // idle outputs
      if (fetch_idle) begin
        check("idle consumer", st_cons, cfg_prod);
        check("idle output", desc_valid, 1'b0);
      end

      // software: produce, reset the queue after errors, pause with soft stop
      cfg_qreset <= 0;
      if (16'(sw_prod - st_cons) < (17'd1 << cfg_size_log2) && $urandom_range(0, 7) == 0) begin
        entry_index[sw_prod&((1<<cfg_size_log2)-1)] = sw_prod;
        sw_prod = sw_prod + 1;
      end
      cfg_prod <= sw_prod;
      if (qreset_wait > 0) begin
        qreset_wait--;
        if (qreset_wait == 0) begin
          cfg_qreset <= 1;
        end
      end else if (MODE == 1 && $urandom_range(0, 2999) == 0) begin
        cfg_qreset <= 1;
      end
      if (MODE == 0) begin
        if (stop_left > 0) begin
          stop_left--;
          if (stop_left == 0) soft_stop <= 0;
        end else if ($urandom_range(0, 3999) == 0) begin
          soft_stop <= 1;
          stop_left = $urandom_range(50, 400);
          n_stop++;
        end
      end
    end
  end

  // no request starts in the cycle after soft stop was seen
  logic arvalid_prev, soft_prev;
  always @(posedge clk) begin
    arvalid_prev <= arvalid && rst_n;
    soft_prev <= soft_stop && rst_n;
    if (rst_n && soft_prev && arvalid && !arvalid_prev) begin
      errors++;
      $error("request started during soft stop");
    end
  end

  // consumer index follows the producer after a queue reset
  logic qreset_prev;
  logic [15:0] qreset_target;
  always @(posedge clk) begin
    qreset_prev   <= rst_n && cfg_qreset;
    qreset_target <= cfg_prod;
    if (rst_n && qreset_prev) begin
      check("consumer after queue reset", st_cons, qreset_target);
      check("halt cleared", st_halt, 1'b0);
    end
  end

  // directed monitor: requests after a read error, and descriptors taken by
  // admission, which must be whole, in order and never a flushed one
  logic error_taken;
  logic ar_open;
  int unsigned ar_count;
  int unsigned error_events;
  logic [15:0] pop_index;
  int pop_beat;
  logic started[2];
  logic flushed[2];
  int unsigned delivered[2];

  task automatic directed_clear();
    error_taken = 0;
    ar_count = 0;
    error_events = 0;
    pop_beat = 0;
    for (int k = 0; k < 2; k++) begin
      started[k]   = 0;
      flushed[k]   = 0;
      delivered[k] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (directed && rst_n) begin
      if (arvalid && !ar_open && error_taken) begin
        errors++;
        $error("read request raised after a read error at %0t", $time);
      end
      if (arvalid && arready) ar_count++;
      if (ev_desc_err) error_events++;

      if (desc_valid && desc_ready) begin
        if (pop_beat == 0) begin
          pop_index = desc_index;
          check("directed index in range", desc_index < 2, 1'b1);
          if (desc_index < 2) begin
            check($sformatf("descriptor %0d after its flush", desc_index), flushed[desc_index],
                  1'b0);
            started[desc_index] = 1;
          end
        end
        check("directed index held", desc_index, pop_index);
        check($sformatf("directed data of %0d beat %0d", pop_index, pop_beat), desc_data, content(
              pop_index, pop_beat));
        check("directed last", desc_last, pop_beat == BEATS - 1);
        pop_beat = (pop_beat == BEATS - 1) ? 0 : pop_beat + 1;
        if (pop_beat == 0 && pop_index < 2) delivered[pop_index]++;
      end

      // every descriptor of which no beat has been taken up to this edge is flushed
      if (cfg_qreset) begin
        for (int k = 0; k < 2; k++) if (!started[k] && k < cfg_prod) flushed[k] = 1;
      end

      if (rvalid && rready && rresp != 2'b00) error_taken = 1;
    end
    ar_open <= rst_n && arvalid && !arready;
  end

  task automatic directed_reset(input logic ready);
    rst_n <= 1'b0;
    arready <= 1'b1;
    rvalid <= 1'b0;
    rresp <= 2'b00;
    rlast <= 1'b0;
    cfg_qreset <= 1'b0;
    soft_stop <= 1'b0;
    cfg_prod <= 16'd0;
    desc_ready <= ready;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    directed_clear();
    @(posedge clk);
  endtask

  // one burst of ring entry index, an error response on beat err_beat
  task automatic directed_burst(input logic [15:0] index, input int err_beat);
    for (int b = 0; b < BEATS; b++) begin
      rvalid <= 1'b1;
      rdata  <= content(index, b);
      rresp  <= (b == err_beat) ? 2'b10 : 2'b00;
      rlast  <= (b == BEATS - 1);
      do @(posedge clk); while (!rready);
    end
    rvalid <= 1'b0;
  endtask

  task automatic directed_wait_request();
    do @(posedge clk); while (!(arvalid && arready));
  endtask

  // The producer index moves from 1 to 2 in the cycle the first beat of
  // entry 0 returns with an error, shift cycles later or earlier. No request
  // may be raised once that beat is taken, until the queue reset.
  task automatic directed_halt(input int shift);
    directed_reset(1'b1);
    cfg_prod <= 16'd1;
    directed_wait_request();
    repeat (3) @(posedge clk);
    if (shift < 0) begin
      cfg_prod <= 16'd2;
      @(posedge clk);
    end
    fork
      directed_burst(16'd0, 0);
      begin
        repeat (shift > 0 ? shift : 0) @(posedge clk);
        cfg_prod <= 16'd2;
      end
    join
    // a request raised before the error is answered and its beats dropped
    if (ar_count > 1) directed_burst(16'd1, -1);
    repeat (60) @(posedge clk);
    check("error beats taken", error_taken, 1'b1);
    check("halt after error", st_halt, 1'b1);
    check("consumer at failed entry", st_cons, 16'd0);
    check("one error event", error_events, 1);
    check("requests before the error", ar_count, (shift < 0) ? 2 : 1);
    check("no descriptor after error", delivered[0] + delivered[1], 0);
    check("axi idle after error", axi_idle, 1'b1);

    // the queue restarts at the producer index
    cfg_qreset <= 1'b1;
    @(posedge clk);
    cfg_qreset <= 1'b0;
    error_taken = 0;
    @(posedge clk);
    check("consumer after queue reset", st_cons, 16'd2);
    check("halt cleared", st_halt, 1'b0);
  endtask

  // Entry 0 arrives whole and QRESET is written delay cycles after its last
  // beat, while its first beats move from the ram towards admission.
  task automatic directed_flush(input int delay, input logic ready);
    directed_reset(ready);
    cfg_prod <= 16'd1;
    directed_wait_request();
    directed_burst(16'd0, -1);
    repeat (delay) @(posedge clk);
    cfg_qreset <= 1'b1;
    @(posedge clk);
    cfg_qreset <= 1'b0;
    repeat (10) @(posedge clk);
    desc_ready <= 1'b1;
    repeat (60) @(posedge clk);

    // entry 1 after the reset is delivered whole
    cfg_prod <= 16'd2;
    directed_wait_request();
    directed_burst(16'd1, -1);
    repeat (60) @(posedge clk);
    check($sformatf("descriptor 0 with a queue reset %0d cycles after it", delay), delivered[0],
          started[0] ? 1 : 0);
    check("descriptor 1 after the queue reset", delivered[1], 1);
    check("idle after the queue reset", fetch_idle, 1'b1);
  endtask

  int unsigned flush_kept = 0, flush_dropped = 0;

  task automatic directed_cases();
    directed = 1'b1;
    cfg_size_log2 = 4'd4;
    for (int shift = -1; shift <= 1; shift++) directed_halt(shift);
    for (int delay = 0; delay <= 5; delay++) begin
      for (int ready = 0; ready < 2; ready++) begin
        directed_flush(delay, ready[0]);
        if (started[0]) flush_kept++;
        else flush_dropped++;
      end
    end
    // both outcomes must be seen, or the cases missed the window
    check("flush cases with descriptor 0 kept", flush_kept > 0, 1'b1);
    check("flush cases with descriptor 0 dropped", flush_dropped > 0, 1'b1);
    rst_n <= 1'b0;
    @(posedge clk);
    directed = 1'b0;
  endtask

  int   first_desc = 0;
  logic rst_n_prev = 1'b0;
  always @(posedge clk) rst_n_prev <= rst_n;
  always @(negedge clk) begin
    if (rst_n && !rst_n_prev && !directed) begin
      // first cycle after reset: a descriptor is already waiting
      entry_index[0] = 0;
      sw_prod = 1;
      cfg_prod = 1;
      first_desc++;
    end
  end

  initial begin
    salt = $urandom;
    err_rate = 0;
    cfg_enable = 1;
    cfg_base = {8'h12, 22'($urandom), 10'd0};
    cfg_size_log2 = 4'($urandom_range(0, 5));
    cfg_prod = 0;
    for (int k = 0; k < 4096; k++) entry_index[k] = 16'hFFFF;
    if (MODE == 1) begin
      directed_cases();
      cfg_size_log2 = 4'($urandom_range(0, 5));
      cfg_prod = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (MODE == 1) err_rate = 3000;
    repeat (CYCLES / 3) @(posedge clk);
    // reset in the middle of a burst
    while (!(rvalid && bursts.size() > 0 && bursts[0].beat > 3)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    cfg_size_log2 <= 4'($urandom_range(1, 6));
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 3) @(posedge clk);
    cfg_enable <= 0;
    repeat (500) @(posedge clk);
    cfg_enable <= 1;
    repeat (CYCLES / 3) @(posedge clk);
    $display("descriptors: %0d, errors: %0d, queue resets: %0d, soft stops: %0d", n_desc, n_err,
             n_qreset, n_stop);
    if (n_desc < 100 || (MODE == 1 && (n_err == 0 || n_qreset == 0)) || (MODE == 0 && n_stop == 0) ||
        first_desc != 2) begin
      errors++;
      $error("scenario not reached");
    end
    if (checks > 0 && errors == 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $display("checks: %0d, errors: %0d", checks, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (CYCLES + 20000) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog expired");
    $finish;
  end

endmodule

module tb_desc_fetch_flow;
  tb_desc_fetch #(.MODE(0)) u_tb ();
endmodule

module tb_desc_fetch_err;
  tb_desc_fetch #(.MODE(1)) u_tb ();
endmodule
