module tb_spec_store;

  localparam int DATA_W = 36;
  localparam int ADDR_W = 10;
  localparam int DEPTH = 844;
  localparam int NSTREAM = 8;
  localparam int STORE_LAT = 5;
  localparam int CYCLES = 60000;
  localparam longint WATCHDOG = CYCLES + 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [         3:0] wr_en = '0;
  logic [         3:0] wr_half = '0;
  logic [         2:0] wr_stream = '0;
  logic [4*ADDR_W-1:0] wr_addr = '0;
  logic [4*DATA_W-1:0] wr_data = '0;
  logic [         3:0] cx_wr_en = '0;
  logic                cx_wr_half = 1'b0;
  logic [         2:0] cx_wr_stream = '0;
  logic [4*ADDR_W-1:0] cx_wr_addr = '0;
  logic [4*DATA_W-1:0] cx_wr_data = '0;
  logic                rd_en = 1'b0;
  logic                rd_half = 1'b0;
  logic [         2:0] rd_stream = '0;
  logic [  ADDR_W-1:0] rd_addr = '0;
  wire  [4*DATA_W-1:0] rd_data;

  ipr_spec_store dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (wr_en),
      .wr_half  (wr_half),
      .wr_stream(wr_stream),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .cx_wr_en    (cx_wr_en),
      .cx_wr_half  (cx_wr_half),
      .cx_wr_stream(cx_wr_stream),
      .cx_wr_addr  (cx_wr_addr),
      .cx_wr_data  (cx_wr_data),
      .rd_en    (rd_en),
      .rd_half  (rd_half),
      .rd_stream(rd_stream),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data)
  );

  ipr_corr_store_chk u_store_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (wr_en),
      .wr_half  (wr_half),
      .wr_stream(wr_stream),
      .wr_addr  (wr_addr),
      .rd_en    (rd_en),
      .rd_half  (rd_half),
      .rd_stream(rd_stream),
      .rd_addr  (rd_addr)
  );

  // model: one word per (half, stream, sub-bank, address), in port order
  logic [DATA_W-1:0] model[2][NSTREAM][4][DEPTH];
  bit known[2][NSTREAM][4][DEPTH];

  typedef struct {
    longint due;
    logic [4*DATA_W-1:0] word;
    bit [3:0] valid;
  } read_t;

  read_t pending[$];
  logic [4*DATA_W-1:0] held;
  bit [3:0] held_valid = '0;

  int errors = 0;
  int compared = 0;
  int words_compared = 0;
  int raw_hits = 0;
  int resets = 0;
  int first_after_reset = 0;
  longint cycle = 0;

  // the last writes, to aim reads right behind them
  int last_half[4];
  int last_stream = -1;
  int last_addr[4];
  bit [3:0] last_en = '0;

  // test knobs
  int write_pct = 70;
  int read_pct = 70;
  int addr_span = 8;
  int raw_pct = 30;
  // canceller writes, drawn only by spec_store_cx
  int cx_pct = 0;
  int cx_writes = 0;

  function automatic int pick_addr();
    if ($urandom_range(99) < 10) return DEPTH - 1 - $urandom_range(addr_span - 1);
    return $urandom_range(addr_span - 1);
  endfunction

  // draw the next cycle's requests, keeping reads and writes out of one bank
  task automatic drive_random();
    wr_en     = '0;
    wr_stream = 3'($urandom_range(NSTREAM - 1));
    for (int c = 0; c < 4; c++) begin
      wr_half[c] = 1'($urandom_range(1));
      wr_addr[c*ADDR_W+:ADDR_W] = ADDR_W'(pick_addr());
      wr_data[c*DATA_W+:DATA_W] = {$urandom, $urandom};
      wr_en[c] = ($urandom_range(99) < write_pct);
    end
    rd_en = ($urandom_range(99) < read_pct);
    if (last_stream >= 0 && last_en != 0 && $urandom_range(99) < raw_pct) begin
      int c;
      do c = $urandom_range(3); while (!last_en[c]);
      rd_half   = 1'(last_half[c]);
      rd_stream = 3'(last_stream);
      rd_addr   = ADDR_W'(last_addr[c]);
    end else begin
      rd_half   = 1'($urandom_range(1));
      rd_stream = 3'($urandom_range(NSTREAM - 1));
      rd_addr   = ADDR_W'(pick_addr());
    end
    if (rd_en) begin
      for (int c = 0; c < 4; c++) begin
        if (wr_en[c] && wr_half[c] == rd_half && wr_stream == rd_stream) wr_en[c] = 1'b0;
      end
    end

    // canceller writes stay out of the read's bank and out of every group that the
    // extraction writes in the same clock, as the schedule keeps them
    cx_wr_en     = '0;
    if (cx_pct == 0) return;
    cx_wr_half   = 1'($urandom_range(1));
    cx_wr_stream = 3'($urandom_range(NSTREAM - 1));
    for (int c = 0; c < 4; c++) begin
      cx_wr_addr[c*ADDR_W+:ADDR_W] = ADDR_W'(pick_addr());
      cx_wr_data[c*DATA_W+:DATA_W] = {$urandom, $urandom};
      cx_wr_en[c] = ($urandom_range(99) < cx_pct);
      if (rd_en && cx_wr_half == rd_half && cx_wr_stream == rd_stream) cx_wr_en[c] = 1'b0;
      if (wr_en[c] && wr_half[c] == cx_wr_half && wr_stream[2] == cx_wr_stream[2])
        cx_wr_en[c] = 1'b0;
    end
  endtask

  task automatic idle();
    wr_en = '0;
    cx_wr_en = '0;
    rd_en = 1'b0;
  endtask

  // reads are answered from the model as it stands before this edge's writes;
  // a read never meets a write in its own bank, so the order within the edge
  // does not matter
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (rd_en) begin
        read_t r;
        r.due = cycle + STORE_LAT;
        for (int c = 0; c < 4; c++) begin
          r.word[c*DATA_W+:DATA_W] = model[rd_half][rd_stream][c][rd_addr];
          r.valid[c] = known[rd_half][rd_stream][c][rd_addr];
          if (last_stream == rd_stream && last_en[c] && last_half[c] == rd_half &&
              last_addr[c] == rd_addr)
            raw_hits++;
        end
        pending.push_back(r);
      end
      for (int c = 0; c < 4; c++) begin
        if (wr_en[c]) begin
          model[wr_half[c]][wr_stream][c][wr_addr[c*ADDR_W+:ADDR_W]] = wr_data[c*DATA_W+:DATA_W];
          known[wr_half[c]][wr_stream][c][wr_addr[c*ADDR_W+:ADDR_W]] = 1'b1;
        end
        if (cx_wr_en[c]) begin
          model[cx_wr_half][cx_wr_stream][c][cx_wr_addr[c*ADDR_W+:ADDR_W]] =
              cx_wr_data[c*DATA_W+:DATA_W];
          known[cx_wr_half][cx_wr_stream][c][cx_wr_addr[c*ADDR_W+:ADDR_W]] = 1'b1;
          cx_writes++;
        end
      end
      last_en     <= wr_en;
      last_stream <= wr_stream;
      for (int c = 0; c < 4; c++) begin
        last_half[c] <= wr_half[c];
        last_addr[c] <= wr_addr[c*ADDR_W+:ADDR_W];
      end
    end else begin
      last_en <= '0;
    end
  end

  // read data is due exactly STORE_LAT edges after the request and is held
  // until the next read returns
  always @(negedge clk) begin
    if (pending.size() != 0 && pending[0].due == cycle) begin
      read_t r;
      r = pending.pop_front();
      held = r.word;
      held_valid = r.valid;
      compared++;
    end
    for (int c = 0; c < 4; c++) begin
      if (held_valid[c]) begin
        words_compared++;
        if (rd_data[c*DATA_W+:DATA_W] !== held[c*DATA_W+:DATA_W]) begin
          errors++;
          if (errors < 10)
            $error("cycle %0d sub-bank %0d: read %h, expected %h", cycle, c,
                   rd_data[c*DATA_W+:DATA_W], held[c*DATA_W+:DATA_W]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // a reset drops the requests in flight: their words become unknown and
  // their reads are not answered
  task automatic reset_now(input int length);
    idle();
    rst_n = 1'b0;
    resets++;
    for (int h = 0; h < 2; h++)
      for (int s = 0; s < NSTREAM; s++)
        for (int c = 0; c < 4; c++)
          for (int a = 0; a < DEPTH; a++) known[h][s][c][a] = 1'b0;
    pending.delete();
    held_valid = '0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // a write and a read of the same word in the next cycle
  task automatic write_then_read(input int half, input int stream, input int sub, input int addr,
                                 input int gap);
    wr_en = '0;
    wr_en[sub] = 1'b1;
    wr_half[sub] = 1'(half);
    wr_stream = 3'(stream);
    wr_addr[sub*ADDR_W+:ADDR_W] = ADDR_W'(addr);
    wr_data[sub*DATA_W+:DATA_W] = {$urandom, $urandom};
    rd_en = 1'b0;
    @(negedge clk);
    wr_en = '0;
    repeat (gap) @(negedge clk);
    rd_en = 1'b1;
    rd_half = 1'(half);
    rd_stream = 3'(stream);
    rd_addr = ADDR_W'(addr);
    @(negedge clk);
    rd_en = 1'b0;
  endtask

  initial begin
    string name;
    if ($value$plusargs("IPR_TEST=%s", name) && name == "spec_store_cx") cx_pct = 40;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // fill one word of every bank, then read each back
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < NSTREAM; s++) begin
        wr_en = 4'hf;
        wr_stream = 3'(s);
        for (int c = 0; c < 4; c++) begin
          wr_half[c] = 1'(h);
          wr_addr[c*ADDR_W+:ADDR_W] = ADDR_W'(h * 100 + s);
          wr_data[c*DATA_W+:DATA_W] = {$urandom, $urandom};
        end
        @(negedge clk);
      end
    end
    idle();
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < NSTREAM; s++) begin
        rd_en = 1'b1;
        rd_half = 1'(h);
        rd_stream = 3'(s);
        rd_addr = ADDR_W'(h * 100 + s);
        @(negedge clk);
      end
    end
    idle();
    repeat (STORE_LAT + 2) @(negedge clk);

    // a read right behind a write of its word, and one to four clocks later
    for (int gap = 0; gap < 5; gap++) begin
      write_then_read(gap & 1, gap, gap & 3, 17 + gap, gap);
      repeat (STORE_LAT + 1) @(negedge clk);
    end

    // random traffic on few words, so that reads meet recent writes often
    for (int n = 0; n < CYCLES / 2; n++) begin
      drive_random();
      @(negedge clk);
    end

    // reset in mid-traffic, with an access in the first cycle after it
    for (int k = 0; k < 3; k++) begin
      for (int n = 0; n < 500 + k * 37; n++) begin
        drive_random();
        @(negedge clk);
      end
      reset_now(1 + k * 3);
      write_then_read(k & 1, 7 - k, k, 3 + k, 0);
      first_after_reset++;
      repeat (STORE_LAT + 1) @(negedge clk);
    end

    // wide addresses, sparse traffic
    addr_span = DEPTH / 2;
    write_pct = 40;
    read_pct = 40;
    for (int n = 0; n < CYCLES / 4; n++) begin
      drive_random();
      @(negedge clk);
    end
    idle();
    repeat (STORE_LAT + 4) @(negedge clk);

    $display("%0d reads, %0d words compared, %0d reads right behind a write, %0d resets, %0d errors",
             compared, words_compared, raw_hits, resets, errors);
    $display("%0d canceller writes", cx_writes);
    if (errors == 0 && compared > 1000 && raw_hits > 100 && first_after_reset == 3 &&
        pending.size() == 0 && (cx_pct == 0 || cx_writes > 1000))
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
