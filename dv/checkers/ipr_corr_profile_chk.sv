module ipr_corr_profile_chk #(
    parameter int PW = 32,
    parameter int AW = 11
) (
    input logic                clk,
    input logic                rst_n,
    input logic                fin_wr_en,
    input logic [      AW-1:0] fin_wr_addr,
    input logic [         3:0] fin_wr_log2n,
    input logic [    4*PW-1:0] fin_wr_data,
    input logic                pb_rd_en,
    input logic [        11:0] pb_rd_addr,
    input logic [    4*PW-1:0] pb_rd_data,
    input logic [         3:0] read_sel_reg,
    input logic [         3:0] hold_sel_reg,
    input logic [         3:0] bank_en,
    input logic [         3:0] bank_we,
    input logic [4*(AW-2)-1:0] bank_addr,
    input logic [  4*4*PW-1:0] bank_wdata,
    input logic                rsv_valid,
    input logic [        31:0] rsv_mask,
    input logic                pf_done,
    input logic                rsv_head_valid,
    input logic [        31:0] busy_reg
);

  localparam int BANKS = 4;
  localparam int ROW_W = AW - 2;
  localparam int WORD_W = 4 * PW;
  localparam int WORDS = 1 << AW;

  default clocking cb @(posedge clk);
  endclocking

  // bank and row of a word in a profile of 2^bits words
  function automatic logic [1:0] bank_of(input int address, input int bits);
    bank_of[1] = address[bits-1];
    bank_of[0] = address[0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input int address, input int bits);
    int high;
    int low;
    high = address >> bits;
    low  = (address % (1 << (bits - 1))) >> 1;
    return ROW_W'((high << (bits - 2)) | low);
  endfunction

  function automatic bit writes(input logic [1:0] bank, input logic [ROW_W-1:0] row,
                                input logic [WORD_W-1:0] data);
    return bank_en[bank] && bank_we[bank] && bank_addr[bank*ROW_W+:ROW_W] == row &&
        bank_wdata[bank*WORD_W+:WORD_W] == data;
  endfunction

  // data and size shadows, bits 0 for a word not written since reset
  logic [WORD_W-1:0] shadow_data[WORDS];
  int shadow_bits[WORDS];

  // requested write
  wire write_now = rst_n && fin_wr_en;
  int write_bits;
  logic [1:0] write_bank;
  logic [ROW_W-1:0] write_row;

  always_comb begin
    write_bits = int'(fin_wr_log2n) - 2;
    write_bank = bank_of(int'(fin_wr_addr), write_bits);
    write_row  = row_of(int'(fin_wr_addr), write_bits);
  end

  // a write not made in its own clock is due in the next
  logic pend_valid;
  logic [AW-1:0] pend_addr;
  logic [1:0] pend_bank;
  logic [ROW_W-1:0] pend_row;
  logic [WORD_W-1:0] pend_data;
  logic pend_last;
  wire landed_now = write_now && writes(write_bank, write_row, fin_wr_data);
  wire landed_pend = pend_valid && writes(pend_bank, pend_row, pend_data);
  wire held_now = write_now && !landed_now;

  // read request and the read issued to the banks one clock later
  wire request = rst_n && pb_rd_en;
  wire [AW-1:0] request_addr = pb_rd_addr[AW-1:0];
  int request_bits;
  logic issue_valid;
  logic [AW-1:0] issue_addr;
  logic [1:0] issue_bank;
  logic [ROW_W-1:0] issue_row;
  logic [1:0] expect_valid;
  logic [WORD_W-1:0] expect_data[2];

  assign request_bits = shadow_bits[request_addr];

  // previous request and write, for the port rules
  logic prev_read_valid;
  logic [AW-1:0] prev_read_addr;
  int prev_read_bits;
  logic prev_write_valid;
  logic [1:0] prev_write_bank;
  int prev_write_bits;

  wire prev_read_last = prev_read_valid && prev_read_bits > 0 &&
      (int'(prev_read_addr) % (1 << prev_read_bits)) == (1 << prev_read_bits) - 1;
  wire request_first = request_bits > 0 && (int'(request_addr) % (1 << request_bits)) == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (shadow_bits[i]) shadow_bits[i] <= 0;
      pend_valid <= 1'b0;
      issue_valid <= 1'b0;
      expect_valid <= 2'b00;
      prev_read_valid <= 1'b0;
      prev_write_valid <= 1'b0;
    end else begin
      if (fin_wr_en) begin
        shadow_data[fin_wr_addr] <= fin_wr_data;
        shadow_bits[fin_wr_addr] <= write_bits;
      end
      pend_valid <= held_now;
      if (held_now) begin
        pend_addr <= fin_wr_addr;
        pend_bank <= write_bank;
        pend_row  <= write_row;
        pend_data <= fin_wr_data;
        pend_last <= (int'(fin_wr_addr) % (1 << write_bits)) == (1 << write_bits) - 1;
      end
      issue_valid <= pb_rd_en;
      issue_addr <= request_addr;
      issue_bank <= bank_of(int'(request_addr), request_bits);
      issue_row <= row_of(int'(request_addr), request_bits);
      expect_valid <= {expect_valid[0], pb_rd_en};
      expect_data[0] <= shadow_data[request_addr];
      expect_data[1] <= expect_data[0];
      prev_read_valid <= pb_rd_en;
      prev_read_addr <= request_addr;
      prev_read_bits <= request_bits;
      prev_write_valid <= fin_wr_en;
      prev_write_bank <= write_bank;
      prev_write_bits <= write_bits;
    end
  end

  // accesses a bank, counted from the computed requests
  int access_count[BANKS];
  logic [BANKS-1:0] explained_write;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      access_count[b] = int'(issue_valid && issue_bank == b) +
          int'(landed_now && write_bank == b) + int'(landed_pend && pend_bank == b);
      explained_write[b] = (landed_now && write_bank == b) || (landed_pend && pend_bank == b);
    end
  end

  default disable iff (!rst_n);

  // port rules
  a_write_size :
  assert property (fin_wr_en |-> fin_wr_log2n inside {4'd8, 4'd10, 4'd11})
  else $error("final write with log2n %0d", $sampled(fin_wr_log2n));
  a_read_range :
  assert property (pb_rd_en |-> !pb_rd_addr[11])
  else $error("read of word %0d, past the final profiles", $sampled(pb_rd_addr));
  a_read_written :
  assert property (pb_rd_en |-> request_bits > 0)
  else $error("read of word %0d, not written since reset", $sampled(request_addr));
  a_read_order :
  assert property (pb_rd_en && prev_read_valid |->
      (!prev_read_last && request_addr == prev_read_addr + 1'b1) ||
      (prev_read_last && request_first))
  else $error("read of word %0d after word %0d", $sampled(request_addr), $sampled(prev_read_addr));
  a_write_bank_changes :
  assert property (fin_wr_en && prev_write_valid |-> write_bank != prev_write_bank)
  else $error("final writes in consecutive clocks to bank %0d", $sampled(write_bank));

  // every write made in its clock or the next, at its own bank, row and data
  a_write_lands :
  assert property (pend_valid |-> landed_pend)
  else $error("final word %0d not written a clock late", $sampled(pend_addr));
  a_read_issued :
  assert property (issue_valid |-> bank_en[issue_bank] && !bank_we[issue_bank] &&
      bank_addr[issue_bank*ROW_W+:ROW_W] == issue_row)
  else $error("read of word %0d not issued to its bank and row", $sampled(issue_addr));
  a_no_stray_write :
  assert property ((bank_en & bank_we) == explained_write)
  else
    $error("bank writes %b, expected %b", $sampled(bank_en & bank_we), $sampled(explained_write));
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_one_access :
    assert property (access_count[b] <= 1)
    else $error("bank %0d sees %0d accesses in one clock", b, $sampled(access_count[b]));
  end

  // the hold register
  a_held_bank_free :
  assert property ((hold_sel_reg & read_sel_reg) == 4'd0)
  else $error("held word's bank %b read", $sampled(hold_sel_reg));
  a_hold_single :
  assert property ($onehot0(hold_sel_reg));
  a_clash_finds_room :
  assert property (write_now && issue_valid && issue_bank == write_bank |->
      !pend_valid || landed_pend)
  else $error("final word %0d meets a full hold register", $sampled(fin_wr_addr));
  a_read_not_held :
  assert property (pb_rd_en && pend_valid |-> request_addr != pend_addr)
  else $error("read of held word %0d", $sampled(pend_addr));
  a_read_not_written :
  assert property (pb_rd_en && fin_wr_en |-> request_addr != fin_wr_addr)
  else $error("read of word %0d in the clock of its write", $sampled(fin_wr_addr));

  // the last word written to the address, in the data clock
  a_read_data :
  assert property (expect_valid[1] |-> pb_rd_data == expect_data[1])
  else $error("profile word %h, expected %h", $sampled(pb_rd_data), $sampled(expect_data[1]));

  // final words go only to claimed blocks, and the detector reads only those
  a_final_claimed :
  assert property (fin_wr_en |-> busy_reg[fin_wr_addr[AW-1:6]])
  else $error("final word %0d written outside a claimed block", $sampled(fin_wr_addr));
  a_detector_claimed :
  assert property (issue_valid |-> busy_reg[issue_addr[AW-1:6]])
  else $error("detector reads word %0d of a released block", $sampled(issue_addr));

  // a block is claimed once at a time, and done follows a claim
  a_single_claim :
  assert property (rsv_valid |-> (rsv_mask & busy_reg) == 32'd0);
  a_done_known :
  assert property (pf_done |-> rsv_head_valid);

  // held words
  c_held_256 :
  cover property (held_now && fin_wr_log2n == 4'd8);
  c_held_1024 :
  cover property (held_now && fin_wr_log2n == 4'd10);
  c_held_2048 :
  cover property (held_now && fin_wr_log2n == 4'd11);
  c_held_last_beat :
  cover property (pend_valid && pend_last);
  c_held_then_pause :
  cover property (pend_valid && !pend_last && !fin_wr_en);
  c_held_reader_gap :
  cover property (pend_valid && !issue_valid);

  int held_count[3] = '{0, 0, 0};
  int held_last_count = 0;
  int held_pause_count = 0;
  int held_gap_count = 0;
  int held_reset_count = 0;
  int size_change_count = 0;
  bit running = 1'b0;

  always @(posedge clk) begin
    if (rst_n) running <= 1'b1;
    if (held_now && fin_wr_log2n == 4'd8) held_count[0]++;
    if (held_now && fin_wr_log2n == 4'd10) held_count[1]++;
    if (held_now && fin_wr_log2n == 4'd11) held_count[2]++;
    if (rst_n && pend_valid) begin
      held_last_count += int'(pend_last);
      held_pause_count += int'(!pend_last && !fin_wr_en);
      held_gap_count += int'(!issue_valid);
    end
    if (running && !rst_n && hold_sel_reg != 4'd0) held_reset_count++;
    if (write_now && prev_write_valid && write_bits != prev_write_bits) size_change_count++;
  end

  final begin
    $display("MEASURE prof_buf held words M=256 %0d M=1024 %0d M=2048 %0d", held_count[0],
             held_count[1], held_count[2]);
    $display(
        "MEASURE prof_buf held at a last beat %0d, before a write pause %0d, in a reader gap %0d, at a reset %0d",
        held_last_count, held_pause_count, held_gap_count, held_reset_count);
    $display("MEASURE prof_buf size changes between final writes of consecutive clocks %0d",
             size_change_count);
  end

endmodule

bind ipr_prof_buf ipr_corr_profile_chk #(
    .PW(PW),
    .AW(AW)
) u_corr_profile_chk (.*);
