`include "ipr_defs.vh"
module tb_det_prep_walk #(
    parameter int PT_LAT = 1
);
  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic start = 0;
  logic [5:0] root = 0;
  logic [6:0] pre_first = 0;
  wire ready, pt_rd_en, stop, done, win_valid, win_wide;
  wire  [ 9:0] pt_rd_addr;
  logic [63:0] pt_rd_data;
  wire [6:0] pre_next, pre_count;
  wire [7:0] win_count, win_index, win_id;
  wire [3:0] cur_log2n;
  wire [1:0] win_set;
  wire [10:0] win_start, win_end;
  wire [20:0] win_pos, win_len;

  // table read of PT_LAT cycles
  logic [63:0] table_mem[0:63];
  logic [63:0] table_line[PT_LAT];
  always @(posedge clk) begin
    if (pt_rd_en) table_line[0] <= table_mem[pt_rd_addr[5:0]];
    for (int k = 1; k < PT_LAT; k++) table_line[k] <= table_line[k-1];
  end
  assign pt_rd_data = table_line[PT_LAT-1];

  ipr_det_prep #(
      .PT_LAT(PT_LAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .set(2'd0),
      .tag(4'd0),
      .root(root),
      .pre_first(pre_first),
      .npre(7'd5),
      .lcode(`IPR_L_1151),
      .log2n(4'd11),
      .ready(ready),
      .pt_rd_en(pt_rd_en),
      .pt_rd_addr(pt_rd_addr),
      .pt_rd_data(pt_rd_data),
      .stop(stop),
      .pre_next(pre_next),
      .pre_count(pre_count),
      .win_count(win_count),
      .done(done),
      .cur_log2n(cur_log2n),
      .win_valid(win_valid),
      .win_set(win_set),
      .win_index(win_index),
      .win_id(win_id),
      .win_start(win_start),
      .win_end(win_end),
      .win_pos(win_pos),
      .win_len(win_len),
      .win_wide(win_wide)
  );

  function automatic logic [63:0] entry(int r, int cv, int ncs, int nalias, int a0, int a1);
    logic [63:0] e = '0;
    e[`IPR_PT_ROOT] = r;
    e[`IPR_PT_CV] = cv;
    e[`IPR_PT_NCS] = ncs;
    e[`IPR_PT_NALIAS] = nalias;
    e[`IPR_PT_ALIAS0] = a0;
    e[`IPR_PT_ALIAS1] = a1;
    return e;
  endfunction

  int errors = 0;
  int windows = 0;
  always @(posedge clk) if (win_valid) windows++;

  task automatic walk(int r, int first, int want_next, int want_windows, int aliases);
    windows = 0;
    @(posedge clk);
    root <= r;
    pre_first <= first;
    start <= 1;
    @(posedge clk);
    start <= 0;
    while (!stop) @(posedge clk);
    repeat (20) @(posedge clk);
    $display(
        "root %0d from %0d, alias windows on the last entry %0d: next %0d windows %0d (expected %0d and %0d)",
        r, first, aliases, pre_next, windows, want_next, want_windows);
    if (pre_next != want_next || windows != want_windows) begin
      $error("walk of root %0d stopped at %0d with %0d windows", r, pre_next, windows);
      errors++;
    end
  endtask

  // the last entry of root slot 0 carries 0, 1 and 2 alias windows in turn,
  // and the walk of slot 0 must stop at the first entry of slot 1
  initial begin
    for (int a = 0; a <= 2; a++) begin
      table_mem[0] = entry(0, 10, 100, 0, 0, 0);
      table_mem[1] = entry(0, 200, 100, a, 400, 700);
      table_mem[2] = entry(1, 20, 100, 0, 0, 0);
      table_mem[3] = entry(1, 300, 100, 0, 0, 0);
      table_mem[4] = entry(2, 30, 100, 0, 0, 0);
      rst_n = 0;
      repeat (4) @(posedge clk);
      rst_n <= 1;
      repeat (4) @(posedge clk);
      walk(0, 0, 2, 2 + a, a);
      walk(1, pre_next, 4, 2, a);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
