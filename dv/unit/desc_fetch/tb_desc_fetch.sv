`timescale 1ns / 1ps
`include "ipr_defs.vh"

// MODE 0: back-pressure, latency and soft stop; 1: read errors, queue resets and resets in mid-burst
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
  logic allow_one;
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
    allow_one = 0;
    beat_in_desc = 0;
    halted_seen = 0;
    qreset_wait = 0;
    stop_left = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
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

      // a queue reset seen by the unit at this edge
      if (cfg_qreset) begin
        n_qreset++;
        restart_index = cfg_prod;
        restart_pending = 1;
        allow_one = 1;
        halted_seen = 0;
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
            if (desc_index == restart_index) begin
              restart_pending = 0;
            end else if (allow_one && have_last && desc_index == last_index + 1) begin
              allow_one = 0;
            end else begin
              check("index after queue reset", desc_index, restart_index);
              restart_pending = 0;
            end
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

  int   first_desc = 0;
  logic rst_n_prev = 1'b0;
  always @(posedge clk) rst_n_prev <= rst_n;
  always @(negedge clk) begin
    if (rst_n && !rst_n_prev) begin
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
