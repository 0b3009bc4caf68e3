module ipr_cpw_stream (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sample_valid,
    input  wire [ 31:0] sample_data,
    input  wire [ 12:0] sample_position,
    input  wire         sample_rep_first,
    input  wire         sample_rep_last,
    input  wire         sample_block_end,
    input  wire [  1:0] base_third,
    input  wire         rd_en,
    input  wire [ 10:0] rd_word,
    input  wire [  1:0] rd_base_third,
    output wire [159:0] rd_data,
    output wire [ 18:0] peak,
    output wire         done,
    output wire [  2:0] bank_clash
);

  localparam SAMPLE_W = 16;
  localparam RING_W = 20;
  localparam WORD_W = 8 * RING_W;
  localparam DEPTH = 1024;
  localparam BANKS = 3;

  function [1:0] third_of;
    input [1:0] base;
    input high;
    reg [2:0] sum;
    begin
      sum = {1'b0, base} + {2'b00, high};
      third_of = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  // gather three samples, the fourth completes the word
  reg  [31:0] gather_reg                                  [0:2];
  wire [ 1:0] slot = sample_position[1:0];
  wire        word_ready = sample_valid && (slot == 2'd3);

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

  // word operation
  reg              op_valid_reg;
  reg              op_first_reg;
  reg              op_last_reg;
  reg              op_end_reg;
  reg              op_peak_clear_reg;
  reg [       9:0] op_word_reg;
  reg [       1:0] op_third_reg;
  reg [WORD_W-1:0] op_data_reg;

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
    end
  end

  // later repetitions read, add and write back two cycles on
  reg               acc_valid_reg;
  reg               acc_last_reg;
  reg               acc_end_reg;
  reg               acc_peak_clear_reg;
  reg  [       9:0] acc_addr_reg;
  reg  [       1:0] acc_third_reg;
  reg  [WORD_W-1:0] acc_data_reg;
  reg               sum_valid_reg;
  reg               sum_last_reg;
  reg               sum_end_reg;
  reg               sum_peak_clear_reg;
  reg  [       9:0] sum_addr_reg;
  reg  [       1:0] sum_third_reg;
  reg  [WORD_W-1:0] sum_data_reg;
  wire [WORD_W-1:0] bank_word;
  reg  [WORD_W-1:0] sum_word;

  always @(*) begin
    for (p = 0; p < 8; p = p + 1) begin
      sum_word[p*RING_W+:RING_W] = bank_word[p*RING_W+:RING_W] + acc_data_reg[p*RING_W+:RING_W];
    end
  end

  wire op_read = op_valid_reg && !op_first_reg;
  wire op_write = op_valid_reg && op_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= op_read;
      sum_valid_reg <= acc_valid_reg;
    end
    if (op_read) begin
      acc_last_reg       <= op_last_reg;
      acc_end_reg        <= op_end_reg;
      acc_peak_clear_reg <= op_peak_clear_reg;
      acc_addr_reg       <= op_word_reg;
      acc_third_reg      <= op_third_reg;
      acc_data_reg       <= op_data_reg;
    end
    if (acc_valid_reg) begin
      sum_last_reg       <= acc_last_reg;
      sum_end_reg        <= acc_end_reg;
      sum_peak_clear_reg <= acc_peak_clear_reg;
      sum_addr_reg       <= acc_addr_reg;
      sum_third_reg      <= acc_third_reg;
      sum_data_reg       <= sum_word;
    end
  end

  // peak of the final sums as an OR of one's complement magnitudes
  wire final_valid = (op_write && op_last_reg) || (sum_valid_reg && sum_last_reg);
  wire final_clear = op_write ? op_peak_clear_reg : sum_peak_clear_reg;
  wire [WORD_W-1:0] final_word = op_write ? op_data_reg : sum_data_reg;
  reg [18:0] final_magnitude;
  reg [18:0] peak_reg;
  reg done_reg;

  always @(*) begin
    final_magnitude = 19'd0;
    for (p = 0; p < 8; p = p + 1) begin
      final_magnitude = final_magnitude | (final_word[p*RING_W+RING_W-1] ?
                ~final_word[p*RING_W+:19] : final_word[p*RING_W+:19]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= 19'd0;
      done_reg <= 1'b0;
    end else begin
      if (final_valid) begin
        peak_reg <= final_clear ? final_magnitude : peak_reg | final_magnitude;
      end
      done_reg <= final_valid && (op_write ? op_end_reg : sum_end_reg);
    end
  end

  assign peak = peak_reg;
  assign done = done_reg;

  // banks
  reg [1:0] rd_third_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_third_reg <= third_of(rd_base_third, rd_word[10]);
    end
  end

  wire [WORD_W-1:0] bank_rdata[0:BANKS-1];
  reg [1:0] acc_read_third_reg;

  always @(posedge clk) begin
    acc_read_third_reg <= op_third_reg;
  end

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire write_now = (op_write && op_third_reg == b) || (sum_valid_reg && sum_third_reg == b);
      wire acc_read_now = op_read && op_third_reg == b;
      wire fft_read_now = rd_en && third_of(rd_base_third, rd_word[10]) == b;
      wire [9:0] addr = (op_valid_reg && op_third_reg == b) ? op_word_reg :
                (sum_valid_reg && sum_third_reg == b) ? sum_addr_reg : rd_word[9:0];
      wire [WORD_W-1:0] wdata = (op_write && op_third_reg == b) ? op_data_reg : sum_data_reg;

      assign bank_clash[b] = (write_now && (acc_read_now || fft_read_now))
                || (acc_read_now && fft_read_now);

      // word operations win a clash, the bound checker flags any clash
      ipr_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W),
          .SHAPE("2048x39")
      ) u_bank (
          .clk  (clk),
          .en   (write_now || acc_read_now || fft_read_now),
          .we   (write_now),
          .addr (addr),
          .wdata(wdata),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // the bank index never reaches 3, the fourth entry only closes the decode
  wire [WORD_W-1:0] bank_pick[0:3];
  assign bank_pick[0] = bank_rdata[0];
  assign bank_pick[1] = bank_rdata[1];
  assign bank_pick[2] = bank_rdata[2];
  assign bank_pick[3] = {WORD_W{1'b0}};

  assign bank_word = bank_pick[acc_read_third_reg];
  assign rd_data = bank_pick[rd_third_reg];

endmodule
