module tb_ram_pair #(
    parameter int READ_LAT = 2,
    parameter int DEPTH = 64,
    parameter int WIDTH = 24,
    parameter logic [63:0] SHAPE = "AUTO",
    parameter int CYCLES = 40000
);
  localparam int AW = $clog2(DEPTH);
  localparam longint WATCHDOG = 10 * CYCLES + 10000;

  logic clk = 0;
  logic rst_n = 0;
  logic wr_en = 0;
  logic [AW-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic wr_flush = 0;
  logic rd_en = 0;
  logic [AW-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;

  always #1 clk = ~clk;

  ipr_ram_pair #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LAT(READ_LAT),
      .SHAPE(SHAPE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_flush(wr_flush),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // model
  logic [WIDTH-1:0] model[DEPTH];
  bit model_known[DEPTH];
  int open_row = -1;
  int done_rows[$];

  // reads in flight by age
  bit fl_valid[READ_LAT+1];
  bit fl_known[READ_LAT+1];
  logic [WIDTH-1:0] fl_word[READ_LAT+1];
  int fl_addr[READ_LAT+1];

  int errors = 0;
  int compared = 0;
  int hits_fill = 0;
  int hits_flush = 0;
  int hits_held_write = 0;
  int hits_same_row = 0;
  int resets = 0;
  int first_after_reset = 0;
  longint cycle = 0;

  // reads of the last clocks, for the run rules
  bit read_1 = 0;
  bit read_2 = 0;
  bit change_1 = 0;
  bit gap_next = 0;
  int last_read = -1;
  int last_read_row = -1;
  int held_guess = -1;

  task automatic model_reset();
    if (open_row >= 0) begin
      model_known[2*open_row] = 0;
      model_known[2*open_row+1] = 0;
    end
    foreach (done_rows[i]) begin
      model_known[2*done_rows[i]] = 0;
      model_known[2*done_rows[i]+1] = 0;
    end
    done_rows.delete();
    open_row = -1;
    for (int i = 0; i <= READ_LAT; i++) fl_valid[i] = 0;
    read_1 = 0;
    read_2 = 0;
    change_1 = 0;
    gap_next = 0;
    last_read = -1;
    last_read_row = -1;
    held_guess = -1;
  endtask

  // compare the clock that ends, then apply its requests
  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end

    if (!rst_n) begin
      model_reset();
      return;
    end

    if (fl_valid[READ_LAT] && fl_known[READ_LAT]) begin
      compared++;
      if (rd_data !== fl_word[READ_LAT]) begin
        errors++;
        if (errors < 20)
          $error("address %0d read %h, expected %h", fl_addr[READ_LAT], rd_data,
                 fl_word[READ_LAT]);
      end
    end
    for (int i = READ_LAT; i > 0; i--) begin
      fl_valid[i] = fl_valid[i-1];
      fl_known[i] = fl_known[i-1];
      fl_word[i] = fl_word[i-1];
      fl_addr[i] = fl_addr[i-1];
    end
    fl_valid[0] = 0;

    change_1 = rd_en && last_read_row != int'(rd_addr) / 2;
    if (rd_en) begin
      fl_valid[1] = 1;
      fl_addr[1] = rd_addr;
      fl_known[1] = model_known[rd_addr];
      fl_word[1] = model[rd_addr];
      if (open_row == int'(rd_addr) / 2) hits_fill++;
      if (int'(rd_addr) % 2 == 1 && model_known[rd_addr] && model[rd_addr] == '0) hits_flush++;
      if (last_read_row == int'(rd_addr) / 2) hits_same_row++;
      last_read = rd_addr;
      last_read_row = int'(rd_addr) / 2;
    end

    if (done_rows.size() > 2) void'(done_rows.pop_front());
    if (wr_en) begin
      if (held_guess == int'(wr_addr) / 2) hits_held_write++;
      model[wr_addr] = wr_data;
      model_known[wr_addr] = 1;
      if (wr_addr[0]) begin
        done_rows.push_back(int'(wr_addr) / 2);
        open_row = -1;
      end else begin
        open_row = int'(wr_addr) / 2;
      end
    end else if (wr_flush && open_row >= 0) begin
      model[2*open_row+1] = '0;
      model_known[2*open_row+1] = 1;
      done_rows.push_back(open_row);
      open_row = -1;
    end
    if (rd_en) held_guess = int'(rd_addr) / 2;

    read_2 = read_1;
    read_1 = rd_en;
  endtask

  function automatic bit write_blocked(int addr, bit reading, int raddr);
    if (reading && raddr == addr) return 1;
    for (int i = 1; i < READ_LAT; i++) if (fl_valid[i] && fl_addr[i] == addr) return 1;
    return 0;
  endfunction

  task automatic drive(bit we, int waddr, bit flush, bit re, int raddr);
    wr_en <= we;
    wr_addr <= AW'(waddr);
    wr_data <= we ? WIDTH'($urandom) ^ (WIDTH'($urandom) << 16) : WIDTH'($urandom);
    wr_flush <= flush;
    rd_en <= re;
    rd_addr <= AW'(raddr);
  endtask

  task automatic idle(int n);
    repeat (n) begin
      drive(0, 0, 0, 0, 0);
      step();
    end
  endtask

  task automatic reset_for(int n);
    rst_n <= 0;
    idle(n);
    rst_n <= 1;
    resets++;
  endtask

  // one write and one read in the same clock
  task automatic op(bit we, int waddr, bit flush, bit re, int raddr);
    drive(we, waddr, flush, re, raddr);
    step();
  endtask

  // directed cases
  task automatic directed();
    int base;
    // first access after reset, a write run and its read
    reset_for(3);
    first_after_reset++;
    op(1, 0, 0, 0, 0);
    op(1, 1, 0, 0, 0);
    op(0, 0, 0, 1, 0);
    op(0, 0, 0, 1, 1);
    idle(4);

    // first access after reset is a read of a word never written
    reset_for(2);
    op(0, 0, 0, 1, 2);
    op(0, 0, 0, 1, 3);
    idle(4);

    // back-to-back writes to one row, then its read
    base = 2 * ($urandom % (DEPTH / 2));
    op(1, base, 0, 0, 0);
    op(1, base + 1, 0, 0, 0);
    op(1, base, 0, 0, 0);
    op(1, base + 1, 0, 0, 0);
    op(0, 0, 0, 1, base);
    op(0, 0, 0, 1, base + 1);
    idle(4);

    // read of the word in the write buffer before its partner arrives
    base = 2 * ($urandom % (DEPTH / 2));
    op(1, base, 0, 0, 0);
    op(0, 0, 0, 1, base);
    idle(2);
    op(1, base + 1, 0, 0, 0);
    op(0, 0, 0, 1, base);
    op(0, 0, 0, 1, base + 1);
    idle(4);

    // write into the held row
    base = 2 * ($urandom % (DEPTH / 2));
    op(1, base, 0, 0, 0);
    op(1, base + 1, 0, 0, 0);
    idle(3);
    op(0, 0, 0, 1, base);
    idle(READ_LAT + 1);
    op(1, base, 0, 0, 0);
    op(1, base + 1, 0, 0, 0);
    op(0, 0, 0, 1, base);
    op(0, 0, 0, 1, base + 1);
    idle(4);

    // flush of a half row, read of both halves
    base = 2 * ($urandom % (DEPTH / 2));
    op(1, base, 0, 0, 0);
    op(1, base + 1, 0, 0, 0);
    idle(3);
    op(1, base, 0, 0, 0);
    op(0, 0, 1, 0, 0);
    op(0, 0, 0, 1, base);
    op(0, 0, 0, 1, base + 1);
    idle(4);

    // flush in the clock the row is fetched
    base = 2 * ($urandom % (DEPTH / 2));
    op(1, base, 0, 0, 0);
    op(0, 0, 1, 1, base);
    op(0, 0, 0, 1, base + 1);
    idle(4);

    // reset in mid-run, writes and reads in flight
    base = 2 * ($urandom % (DEPTH / 2 - 2));
    op(1, base, 0, 1, 0);
    op(1, base + 1, 0, 1, 1);
    op(1, base + 2, 0, 1, 2);
    reset_for(2);
    op(0, 0, 0, 1, base);
    op(0, 0, 0, 1, base + 1);
    idle(4);
  endtask

  // random traffic inside the rules
  int w_next = -1;
  int w_left = 0;
  bit w_flush = 0;
  int r_next = -1;
  int r_left = 0;

  task automatic random_clock(int write_pct, int read_pct);
    bit re = 0, we = 0, flush = 0;
    int raddr = 0, waddr = 0;

    // read side
    if (r_left > 0 && !gap_next && ($urandom % 100) < read_pct) begin
      re = 1;
      raddr = r_next;
      r_next = (r_next + 1) % DEPTH;
      r_left--;
    end else if (r_left > 0 && read_1) begin
      // a gap in the run
    end else if (r_left == 0 && !gap_next && (READ_LAT == 2 ? !(read_1 && change_1) : !read_1 && !read_2) &&
                 ($urandom % 100) < read_pct / 2) begin
      int pick = $urandom % 100;
      re = 1;
      if (pick < 30 && (open_row >= 0 || w_next >= 0)) begin
        // near the write run, to read words in the buffer
        raddr = open_row >= 0 ? 2 * open_row : (w_next & ~1);
      end else if (pick < 45 && held_guess >= 0) begin
        raddr = 2 * held_guess;
      end else begin
        raddr = $urandom % DEPTH;
      end
      if (READ_LAT == 2) raddr = raddr & ~1;
      if (READ_LAT == 2 && ($urandom % 8) == 0) begin
        // an odd word on its own
        raddr = raddr | 1;
        r_left = 0;
        r_next = -1;
        gap_next = 1;
      end else begin
        r_next = (raddr + 1) % DEPTH;
        r_left = $urandom % 12;
      end
    end else if (gap_next) begin
      gap_next = 0;
    end
    if (re && r_next == 0) r_left = 0;
    if (re && raddr == DEPTH - 1) r_left = 0;

    // write side
    if (w_flush) begin
      if (($urandom % 100) < write_pct && !(open_row >= 0 && write_blocked(2 * open_row + 1, re, raddr)))
      begin
        flush = 1;
        w_flush = 0;
      end
    end else if (w_left > 0) begin
      if (($urandom % 100) < write_pct && !write_blocked(w_next, re, raddr)) begin
        we = 1;
        waddr = w_next;
        w_next++;
        w_left--;
        if (w_left == 0) begin
          if (waddr % 2 == 0) w_flush = 1;
          w_next = -1;
        end
      end
    end else if (($urandom % 100) < write_pct / 2) begin
      int pick = $urandom % 100;
      if (pick < 20 && held_guess >= 0) w_next = 2 * held_guess;
      else w_next = 2 * ($urandom % (DEPTH / 2));
      w_left = 1 + $urandom % 8;
      if (w_next + w_left > DEPTH) w_left = DEPTH - w_next;
    end

    op(we, waddr, flush, re, raddr);
  endtask

  initial begin
    for (int i = 0; i < DEPTH; i++) model_known[i] = 0;
    for (int i = 0; i <= READ_LAT; i++) fl_valid[i] = 0;
    rst_n <= 0;
    idle(4);
    rst_n <= 1;

    directed();

    for (int n = 0; n < CYCLES; n++) begin
      automatic int load = (n / 2000) % 4;
      if (($urandom % 6000) == 0) begin
        reset_for(1 + $urandom % 3);
        w_left = 0;
        w_flush = 0;
        w_next = -1;
        r_left = 0;
      end else begin
        random_clock(load == 0 ? 100 : 30 + 20 * load, load == 3 ? 100 : 40 + 20 * load);
      end
    end
    idle(8);

    $display("compared %0d reads: %0d from the write buffer rows, %0d flush halves, %0d writes into the held row, %0d reads of a held row, %0d resets",
             compared, hits_fill, hits_flush, hits_held_write, hits_same_row, resets);
    if (errors == 0 && dut.u_ram_pair_chk.failures == 0 && compared > CYCLES / 10 &&
        hits_fill > 0 && hits_flush > 0 && hits_held_write > 0 && resets > 2) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches, %0d checker failures", errors,
               dut.u_ram_pair_chk.failures);
    end
    $finish;
  end

endmodule

module tb_ram_pair_lat2;
  tb_ram_pair #(.READ_LAT(2)) u_tb ();
endmodule

module tb_ram_pair_lat3;
  tb_ram_pair #(.READ_LAT(3)) u_tb ();
endmodule

module tb_ram_pair_macro;
  tb_ram_pair #(
      .READ_LAT(2),
      .DEPTH(1024),
      .WIDTH(128),
      .SHAPE("256x128"),
      .CYCLES(20000)
  ) u_tb ();
endmodule

module tb_ram_pair_macro_lat3;
  tb_ram_pair #(
      .READ_LAT(3),
      .DEPTH(512),
      .WIDTH(16),
      .SHAPE("256x32"),
      .CYCLES(20000)
  ) u_tb ();
endmodule
