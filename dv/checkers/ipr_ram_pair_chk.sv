module ipr_ram_pair_chk #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 128,
    parameter int READ_LAT = 2,
    parameter int AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic wr_en,
    input logic [AW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic wr_flush,
    input logic rd_en,
    input logic [AW-1:0] rd_addr,
    input logic [WIDTH-1:0] rd_data,
    input logic pend_valid_reg,
    input logic array_write,
    input logic row_done,
    input logic [1:0] queue_count_reg,
    input logic queue_push,
    input logic queue_pop,
    input logic last_stage_valid,
    input logic last_stage_ready
);

  int failures = 0;

  default clocking cb @(posedge clk);
  endclocking

  // write runs, tracked apart from the wrapper's own buffer
  logic open_valid;
  logic [AW-2:0] open_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
    end else if (wr_en) begin
      open_valid <= !wr_addr[0];
      open_row   <= wr_addr[AW-1:1];
    end else if (wr_flush) begin
      open_valid <= 1'b0;
    end
  end

  // row changes of the reads, for the read rules
  logic prev_valid;
  logic [AW-2:0] prev_row;
  logic change_1;
  logic tight;
  int since_change;
  wire row_change = rd_en && !(prev_valid && rd_addr[AW-1:1] == prev_row);

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      change_1 <= 1'b0;
      tight <= 1'b0;
      since_change <= 3;
    end else begin
      change_1 <= row_change;
      if (rd_en) begin
        prev_valid <= 1'b1;
        prev_row   <= rd_addr[AW-1:1];
      end
      if (row_change) begin
        since_change <= 1;
        if (since_change >= 3) tight <= 1'b0;
        if (since_change == 1) tight <= 1'b1;
      end else if (since_change < 3) begin
        since_change <= since_change + 1;
      end
    end
  end

  default disable iff (!rst_n);

  flush_alone :
  assert property (!(wr_flush && wr_en))
  else begin
    failures++;
    $error("flush_alone");
  end

  write_address_in_range :
  assert property (wr_en |-> int'(wr_addr) < DEPTH)
  else begin
    failures++;
    $error("write_address_in_range: address %0d of depth %0d", $sampled(wr_addr), DEPTH);
  end

  read_address_in_range :
  assert property (rd_en |-> int'(rd_addr) < DEPTH)
  else begin
    failures++;
    $error("read_address_in_range: address %0d of depth %0d", $sampled(rd_addr), DEPTH);
  end

  odd_write_continues_run :
  assert property (wr_en && wr_addr[0] |-> open_valid && open_row == wr_addr[AW-1:1])
  else begin
    failures++;
    $error("odd_write_continues_run");
  end

  half_row_closed :
  assert property (wr_en && !wr_addr[0] |-> !open_valid)
  else begin
    failures++;
    $error("half_row_closed");
  end

  one_row_waits :
  assert property (row_done |-> !pend_valid_reg || array_write)
  else begin
    failures++;
    $error("one_row_waits");
  end

  fetch_queue_bound :
  assert property (int'(queue_count_reg) + int'(queue_push) - int'(queue_pop) <= 2)
  else begin
    failures++;
    $error("fetch_queue_bound");
  end

  read_on_time :
  assert property (last_stage_valid |-> last_stage_ready)
  else begin
    failures++;
    $error("read_on_time");
  end

  // With two clocks, reads that change row are never in consecutive clocks.
  // With three, such a pair needs a pause of three clocks between row
  // changes since the last pair.
  if (READ_LAT == 2) begin : g_short
    row_change_gap :
    assert property (row_change |-> !change_1)
    else begin
      failures++;
      $error("row_change_gap");
    end
  end else begin : g_long
    row_change_pairs :
    assert property (row_change && change_1 |-> !tight)
    else begin
      failures++;
      $error("row_change_pairs");
    end
  end

  // scoreboard
  logic [WIDTH-1:0] shadow[DEPTH];
  bit known[DEPTH];
  int recent_rows[$];
  logic exp_valid[READ_LAT+1];
  logic exp_known[READ_LAT+1];
  logic [WIDTH-1:0] exp_word[READ_LAT+1];
  logic [AW-1:0] exp_addr[READ_LAT+1];

  initial begin
    for (int i = 0; i < DEPTH; i++) known[i] = 0;
    for (int i = 0; i <= READ_LAT; i++) exp_valid[i] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // the open row and rows completed just before the reset may be lost
      if (open_valid) begin
        known[2*open_row]   = 0;
        known[2*open_row+1] = 0;
      end
      foreach (recent_rows[i]) begin
        known[2*recent_rows[i]]   = 0;
        known[2*recent_rows[i]+1] = 0;
      end
      recent_rows.delete();
      for (int i = 0; i <= READ_LAT; i++) exp_valid[i] = 0;
    end else begin
      if (exp_valid[READ_LAT] && exp_known[READ_LAT]) begin
        read_returns_last_write :
        assert (rd_data === exp_word[READ_LAT])
        else begin
          failures++;
          $error("read_returns_last_write: address %0d read %h, expected %h", exp_addr[READ_LAT],
                 rd_data, exp_word[READ_LAT]);
        end
      end

      // a word is not written, nor zeroed by a flush, from its read request
      // until its data
      if (wr_en || (wr_flush && open_valid)) begin
        logic [AW-1:0] written;
        written = wr_en ? wr_addr : {open_row, 1'b1};
        for (int i = 0; i < READ_LAT; i++) begin
          if (i == 0 ? rd_en && written == rd_addr : exp_valid[i] && written == exp_addr[i]) begin
            failures++;
            $error("no_write_in_flight: address %0d", written);
          end
        end
      end

      for (int i = READ_LAT; i > 0; i--) begin
        exp_valid[i] = exp_valid[i-1];
        exp_known[i] = exp_known[i-1];
        exp_word[i]  = exp_word[i-1];
        exp_addr[i]  = exp_addr[i-1];
      end
      exp_valid[1] = rd_en;
      exp_addr[1]  = rd_addr;
      exp_known[1] = rd_en && known[rd_addr];
      exp_word[1]  = shadow[rd_addr];

      if (recent_rows.size() > 2) recent_rows.pop_front();
      if (wr_en) begin
        shadow[wr_addr] = wr_data;
        known[wr_addr]  = 1;
        if (wr_addr[0]) recent_rows.push_back(int'(wr_addr[AW-1:1]));
      end else if (wr_flush && open_valid) begin
        shadow[2*open_row+1] = '0;
        known[2*open_row+1]  = 1;
        recent_rows.push_back(int'(open_row));
      end
    end
  end

endmodule

bind ipr_ram_pair ipr_ram_pair_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .READ_LAT(READ_LAT),
    .AW(AW)
) u_ram_pair_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .wr_flush(wr_flush),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .pend_valid_reg(pend_valid_reg),
    .array_write(array_write),
    .row_done(row_done),
    .queue_count_reg(queue_count_reg),
    .queue_push(queue_push),
    .queue_pop(queue_pop),
    .last_stage_valid(stage_valid_reg[READ_LAT]),
    .last_stage_ready(stage_ready[READ_LAT])
);
