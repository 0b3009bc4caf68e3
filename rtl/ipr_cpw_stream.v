`include "ipr_defs.vh"

module ipr_cpw_stream (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         sample_valid,
    input  wire [        `IPR_IQ_W-1:0] sample_data,
    input  wire [  `IPR_POSITION_W-1:0] sample_position,
    input  wire                         sample_rep_first,
    input  wire                         sample_rep_last,
    input  wire                         sample_block_end,
    input  wire [`IPR_RING_THIRD_W-1:0] base_third,
    input  wire                         rd_en,
    input  wire [ `IPR_RING_WORD_W-1:0] rd_word,
    input  wire [`IPR_RING_THIRD_W-1:0] rd_base_third,
    output wire [    8*`IPR_RING_W-1:0] rd_data,
    output wire [  `IPR_RING_MAG_W-1:0] peak,
    output wire                         done,
    output wire [                  2:0] bank_clash
);

  localparam SAMPLE_W = `IPR_SAMPLE_W;
  localparam RING_W = `IPR_RING_W;
  localparam WORD_W = 8 * RING_W;
  localparam DEPTH = 1024;
  localparam ADDR_W = 10;
  localparam BANKS = 3;

  function [`IPR_RING_THIRD_W-1:0] third_of;
    input [`IPR_RING_THIRD_W-1:0] base;
    input high;
    reg [2:0] sum;
    begin
      sum = {1'b0, base} + {2'b00, high};
      third_of = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  // gather three samples, the fourth completes the word
  reg  [`IPR_IQ_W-1:0] gather_reg                                  [0:2];
  wire [          1:0] slot = sample_position[1:0];
  wire                 word_ready = sample_valid && (slot == 2'd3);

  always @(posedge clk) begin
    if (sample_valid && slot != 2'd3) begin
      gather_reg[slot] <= sample_data;
    end
  end

  // widen to ring precision
  wire [4*32-1:0] raw_word = {sample_data, gather_reg[2], gather_reg[1], gather_reg[0]};
  reg [WORD_W-1:0] wide_word;
  integer p;

  always @(*) begin
    for (p = 0; p < 8; p = p + 1) begin
      wide_word[p*RING_W+:RING_W] = {
        {(RING_W - SAMPLE_W) {raw_word[p*SAMPLE_W+SAMPLE_W-1]}}, raw_word[p*SAMPLE_W+:SAMPLE_W]
      };
    end
  end

  // word operation, held until the next word of the stream
  reg                         op_valid_reg;
  reg                         op_first_reg;
  reg                         op_last_reg;
  reg                         op_end_reg;
  reg                         op_peak_clear_reg;
  reg [           ADDR_W-1:0] op_word_reg;
  reg [`IPR_RING_THIRD_W-1:0] op_third_reg;
  reg [           WORD_W-1:0] op_data_reg;
  reg [            BANKS-1:0] op_pick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= word_ready;
    end
    if (word_ready) begin
      op_first_reg      <= sample_rep_first;
      op_last_reg       <= sample_rep_last;
      op_end_reg        <= sample_block_end;
      op_peak_clear_reg <= sample_position[12:2] == 11'd0;
      op_word_reg       <= sample_position[11:2];
      op_third_reg      <= third_of(base_third, sample_position[12]);
      op_data_reg       <= wide_word;
      op_pick_reg       <= 3'b001 << third_of(base_third, sample_position[12]);
    end
  end

  // A later repetition reads its word one cycle after the operation and
  // writes the sum three cycles after the read. The operation registers
  // still hold the word then, because a stream's word operations are at
  // least four cycles apart.
  wire op_read = op_valid_reg && !op_first_reg;
  wire op_write = op_valid_reg && op_first_reg;
  reg  read_wait_reg;
  reg  read_data_reg;
  reg  add_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_wait_reg <= 1'b0;
      read_data_reg <= 1'b0;
      add_valid_reg <= 1'b0;
    end else begin
      read_wait_reg <= op_read;
      read_data_reg <= read_wait_reg;
      add_valid_reg <= read_data_reg;
    end
  end

  // transform read request
  reg                         req_en_reg;
  reg [           ADDR_W-1:0] req_word_reg;
  reg [`IPR_RING_THIRD_W-1:0] req_third_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_en_reg <= 1'b0;
    end else begin
      req_en_reg <= rd_en;
    end
    if (rd_en) begin
      req_word_reg  <= rd_word[ADDR_W-1:0];
      req_third_reg <= third_of(rd_base_third, rd_word[ADDR_W]);
    end
  end

  // transform read on its way through the bank
  reg                         rd_cmd_valid_reg;
  reg                         rd_ram_valid_reg;
  reg [`IPR_RING_THIRD_W-1:0] rd_cmd_third_reg;
  reg [            BANKS-1:0] rd_ram_pick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_valid_reg <= 1'b0;
      rd_ram_valid_reg <= 1'b0;
    end else begin
      rd_cmd_valid_reg <= req_en_reg;
      rd_ram_valid_reg <= rd_cmd_valid_reg;
    end
    rd_cmd_third_reg <= req_third_reg;
    rd_ram_pick_reg  <= 3'b001 << rd_cmd_third_reg;
  end

  // Every bank has a command register in front, and the stream registers
  // the word read for an addition and the word read for a job apart from
  // each other, so that no path runs through a bank in one cycle. A stream
  // writes at most one bank a cycle, so its banks share one write register.
  wire [WORD_W-1:0] rdata[0:BANKS-1];
  reg [WORD_W-1:0] acc_word_reg;
  reg [WORD_W-1:0] rd_data_reg;
  reg [WORD_W-1:0] sum_word;
  reg [WORD_W-1:0] wdata_reg;

  always @(posedge clk) begin
    if (read_data_reg) begin
      acc_word_reg <= ({WORD_W{op_pick_reg[0]}} & rdata[0])
          | ({WORD_W{op_pick_reg[1]}} & rdata[1])
          | ({WORD_W{op_pick_reg[2]}} & rdata[2]);
    end
    if (rd_ram_valid_reg) begin
      rd_data_reg <= ({WORD_W{rd_ram_pick_reg[0]}} & rdata[0])
          | ({WORD_W{rd_ram_pick_reg[1]}} & rdata[1])
          | ({WORD_W{rd_ram_pick_reg[2]}} & rdata[2]);
    end
  end

  always @(*) begin
    for (p = 0; p < 8; p = p + 1) begin
      sum_word[p*RING_W+:RING_W] = acc_word_reg[p*RING_W+:RING_W] + op_data_reg[p*RING_W+:RING_W];
    end
  end

  wire write_back = add_valid_reg;
  wire write_any = op_write || write_back;
  wire op_active = op_valid_reg || add_valid_reg;

  always @(posedge clk) begin
    if (write_any) begin
      wdata_reg <= op_write ? op_data_reg : sum_word;
    end
  end

  assign rd_data = rd_data_reg;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire              op_here = op_third_reg == b;
      wire              write_now = write_any && op_here;
      wire              acc_read_now = op_read && op_here;
      wire              fft_read_now = req_en_reg && req_third_reg == b;
      wire [ADDR_W-1:0] addr = (op_active && op_here) ? op_word_reg : req_word_reg;

      assign bank_clash[b] = (write_now && (acc_read_now || fft_read_now))
                || (acc_read_now && fft_read_now);

      reg              cmd_en_reg;
      reg              cmd_we_reg;
      reg [ADDR_W-1:0] cmd_addr_reg;

      // word operations win a clash, the bound checker flags any clash
      always @(posedge clk) begin
        if (!rst_n) begin
          cmd_en_reg <= 1'b0;
          cmd_we_reg <= 1'b0;
        end else begin
          cmd_en_reg <= write_now || acc_read_now || fft_read_now;
          cmd_we_reg <= write_now;
        end
        if (write_now || acc_read_now || fft_read_now) begin
          cmd_addr_reg <= addr;
        end
      end

      ipr_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W),
          .SHAPE("2048x39")
      ) u_bank (
          .clk  (clk),
          .en   (cmd_en_reg),
          .we   (cmd_we_reg),
          .addr (cmd_addr_reg),
          .wdata(wdata_reg),
          .rdata(rdata[b])
      );
    end
  endgenerate

  // peak of the final sums as an OR of one's complement magnitudes, taken
  // from the write register in the cycle after the last write of a word
  reg final_valid_reg;
  reg final_clear_reg;
  reg final_end_reg;
  reg [`IPR_RING_MAG_W-1:0] final_magnitude;
  reg [`IPR_RING_MAG_W-1:0] peak_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      final_valid_reg <= 1'b0;
    end else begin
      final_valid_reg <= write_any && op_last_reg;
    end
    if (write_any) begin
      final_clear_reg <= op_peak_clear_reg;
      final_end_reg   <= op_end_reg;
    end
  end

  always @(*) begin
    final_magnitude = 19'd0;
    for (p = 0; p < 8; p = p + 1) begin
      final_magnitude = final_magnitude | (wdata_reg[p*RING_W+RING_W-1] ?
                ~wdata_reg[p*RING_W+:19] : wdata_reg[p*RING_W+:19]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= 19'd0;
      done_reg <= 1'b0;
    end else begin
      if (final_valid_reg) begin
        peak_reg <= final_clear_reg ? final_magnitude : peak_reg | final_magnitude;
      end
      done_reg <= final_valid_reg && final_end_reg;
    end
  end

  assign peak = peak_reg;
  assign done = done_reg;

endmodule
