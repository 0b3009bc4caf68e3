module ipr_ram_pair #(
    parameter        DEPTH    = 2048,
    parameter        WIDTH    = 128,
    parameter        READ_LAT = 2,
    parameter [63:0] SHAPE    = "AUTO",
    parameter        AW       = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             wr_flush,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  localparam RW = AW - 1;
  localparam ROWS = DEPTH / 2;
  localparam ROW_W = 2 * WIDTH;
  localparam QUEUE = 2;

  // clock phase, reads on even clocks and writes on odd ones
  reg phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  wire read_clock = !phase_reg;

  // write buffer
  wire wr_odd = wr_addr[0];
  wire [RW-1:0] wr_row = wr_addr[AW-1:1];

  reg fill_valid_reg;
  reg [RW-1:0] fill_row_reg;
  reg [WIDTH-1:0] fill_word_reg;
  reg pend_valid_reg;
  reg [RW-1:0] pend_row_reg;
  reg [ROW_W-1:0] pend_data_reg;

  wire flush_row = wr_flush && !wr_en && fill_valid_reg;
  wire row_done = (wr_en && wr_odd) || flush_row;
  wire [ROW_W-1:0] done_data = flush_row ? {{WIDTH{1'b0}}, fill_word_reg} : {wr_data, fill_word_reg};
  wire array_write = phase_reg && pend_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else if (wr_en && !wr_odd) begin
      fill_valid_reg <= 1'b1;
    end else if (row_done) begin
      fill_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wr_en && !wr_odd) begin
      fill_row_reg  <= wr_row;
      fill_word_reg <= wr_data;
    end
  end

  // A row that completes while the previous one waits for its clock would
  // overwrite it. Writes in runs from even addresses leave two clocks between
  // completed rows, so the waiting row has always gone by then.
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
    end else if (row_done) begin
      pend_valid_reg <= 1'b1;
    end else if (array_write) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (row_done) begin
      pend_row_reg  <= flush_row ? fill_row_reg : wr_row;
      pend_data_reg <= done_data;
    end
  end

  // fetch queue
  wire [RW-1:0] rd_row = rd_addr[AW-1:1];

  reg [1:0] queue_count_reg;
  reg [RW-1:0] queue_row_reg[0:QUEUE-1];
  reg last_valid_reg;
  reg [RW-1:0] last_row_reg;
  reg held_valid_reg;
  reg [RW-1:0] held_row_reg;
  reg [ROW_W-1:0] held_data_reg;
  reg held_fresh_reg;
  reg [1:0] held_dirty_reg;

  wire held_hit = held_valid_reg && (held_row_reg == rd_row);
  wire need_fetch = rd_en && !held_hit && !(last_valid_reg && (last_row_reg == rd_row));
  wire queue_empty = (queue_count_reg == 2'd0);
  wire fetch_now = read_clock && (!queue_empty || need_fetch);
  wire [RW-1:0] fetch_row = queue_empty ? rd_row : queue_row_reg[0];
  wire queue_pop = fetch_now && !queue_empty;
  wire queue_push = need_fetch && !(fetch_now && queue_empty);
  wire [1:0] queue_slot = queue_count_reg - {1'b0, queue_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
    end else begin
      queue_count_reg <= queue_slot + {1'b0, queue_push};
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      queue_row_reg[0] <= queue_row_reg[1];
    end
    if (queue_push) begin
      queue_row_reg[queue_slot[0]] <= rd_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else if (need_fetch) begin
      last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (need_fetch) begin
      last_row_reg <= rd_row;
    end
  end

  // row array
  wire [ROW_W-1:0] array_rdata;

  ipr_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W),
      .SHAPE(SHAPE)
  ) u_rows (
      .clk  (clk),
      .en   (fetch_now || array_write),
      .we   (array_write),
      .addr (array_write ? pend_row_reg : fetch_row),
      .wdata(pend_data_reg),
      .rdata(array_rdata)
  );

  // row register
  // The array lags the write buffer, so a fetched row takes the halves that
  // wait in the buffer or are written in the fetch clock from the register
  // and only the rest from the array output of the next clock.
  wire [WIDTH-1:0] held_low = (held_fresh_reg && !held_dirty_reg[0]) ?
                   array_rdata[WIDTH-1:0] : held_data_reg[WIDTH-1:0];
  wire [WIDTH-1:0] held_high = (held_fresh_reg && !held_dirty_reg[1]) ?
                   array_rdata[ROW_W-1:WIDTH] : held_data_reg[ROW_W-1:WIDTH];
  wire [ROW_W-1:0] held_view = {held_high, held_low};

  reg [ROW_W-1:0] held_next;
  reg [1:0] dirty_next;

  always @(*) begin
    held_next  = held_view;
    dirty_next = 2'b00;
    if (fetch_now) begin
      if (pend_valid_reg && (pend_row_reg == fetch_row)) begin
        held_next  = pend_data_reg;
        dirty_next = 2'b11;
      end
      if (fill_valid_reg && (fill_row_reg == fetch_row)) begin
        held_next[WIDTH-1:0] = fill_word_reg;
        dirty_next[0] = 1'b1;
      end
    end

    if (wr_en && (wr_row == (fetch_now ? fetch_row : held_row_reg))) begin
      if (wr_odd) begin
        held_next[ROW_W-1:WIDTH] = wr_data;
        dirty_next[1] = 1'b1;
      end else begin
        held_next[WIDTH-1:0] = wr_data;
        dirty_next[0] = 1'b1;
      end
    end

    if (flush_row && (fill_row_reg == (fetch_now ? fetch_row : held_row_reg))) begin
      held_next[ROW_W-1:WIDTH] = {WIDTH{1'b0}};
      dirty_next[1] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
      held_fresh_reg <= 1'b0;
    end else begin
      held_valid_reg <= held_valid_reg || fetch_now;
      held_fresh_reg <= fetch_now;
    end
  end

  always @(posedge clk) begin
    held_data_reg  <= held_next;
    held_dirty_reg <= dirty_next;
    if (fetch_now) begin
      held_row_reg <= fetch_row;
    end
  end

  // read pipeline
  // A read takes its word from the row register in its request clock when
  // its row is held, or else in the clock its row arrives from the array.
  reg              stage_valid_reg[1:READ_LAT];
  reg              stage_odd_reg  [1:READ_LAT];
  reg              stage_ready_reg[1:READ_LAT];
  reg  [   RW-1:0] stage_row_reg  [1:READ_LAT];
  reg  [WIDTH-1:0] stage_word_reg [1:READ_LAT];
  reg  [WIDTH-1:0] rd_last_reg;

  wire             stage_ready    [0:READ_LAT];
  wire [WIDTH-1:0] stage_word     [0:READ_LAT];

  assign stage_ready[0] = held_hit;
  assign stage_word[0]  = rd_addr[0] ? held_high : held_low;

  genvar s;
  generate
    for (s = 1; s <= READ_LAT; s = s + 1) begin : g_stage
      wire arrives = held_fresh_reg && (held_row_reg == stage_row_reg[s]);

      assign stage_ready[s] = stage_ready_reg[s] || arrives;
      assign stage_word[s] = stage_ready_reg[s] ? stage_word_reg[s] :
                             (stage_odd_reg[s] ? held_high : held_low);
    end
  endgenerate

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 1; k <= READ_LAT; k = k + 1) begin
        stage_valid_reg[k] <= 1'b0;
      end
    end else begin
      stage_valid_reg[1] <= rd_en;
      for (k = 2; k <= READ_LAT; k = k + 1) begin
        stage_valid_reg[k] <= stage_valid_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    stage_odd_reg[1]   <= rd_addr[0];
    stage_row_reg[1]   <= rd_row;
    stage_ready_reg[1] <= stage_ready[0];
    stage_word_reg[1]  <= stage_word[0];
    for (k = 2; k <= READ_LAT; k = k + 1) begin
      stage_odd_reg[k]   <= stage_odd_reg[k-1];
      stage_row_reg[k]   <= stage_row_reg[k-1];
      stage_ready_reg[k] <= stage_ready[k-1];
      stage_word_reg[k]  <= stage_word[k-1];
    end
  end

  // read data held until the next read returns
  always @(posedge clk) begin
    if (stage_valid_reg[READ_LAT]) begin
      rd_last_reg <= stage_word[READ_LAT];
    end
  end

  assign rd_data = stage_valid_reg[READ_LAT] ? stage_word[READ_LAT] : rd_last_reg;

endmodule
