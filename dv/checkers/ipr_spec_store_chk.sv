module ipr_spec_store_chk #(
    parameter int NSUB   = 4,
    parameter int NGROUP = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_en,
    input logic [NGROUP-1:0] group_hit,
    input logic [  NSUB-1:0] wr_en_reg,
    input logic [  NSUB-1:0] wr_half_reg,
    input logic [       2:0] wr_stream_reg,
    input logic [  NSUB-1:0] cx_wr_en_reg,
    input logic              cx_wr_half_reg,
    input logic [       2:0] cx_wr_stream_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a read comes back from exactly one group of each sub-bank, four clocks
  // after the port, and nothing else reaches the output stage
  for (genvar s = 0; s < NSUB; s++) begin : g_sub
    logic [NGROUP/NSUB-1:0] column;
    for (genvar g = 0; g < NGROUP / NSUB; g++) begin : g_group
      assign column[g] = group_hit[g*NSUB+s];
    end

    a_one_group :
    assert property ($onehot0(column))
    else $error("spectrum store sub-bank %0d: groups %b hit in one cycle", s, column);

    a_read_returns :
    assert property (rd_en |-> ##4 $onehot(column))
    else $error("spectrum store sub-bank %0d: read not returned by one group", s);
  end

  // Extraction and canceller writes go to different halves. A canceller write
  // that meets an extraction write in one bank, or only in one group of banks,
  // is dropped by the store.
  for (genvar c = 0; c < NSUB; c++) begin : g_write
    wire meet_group = wr_en_reg[c] && cx_wr_en_reg[c] && (wr_half_reg[c] == cx_wr_half_reg)
        && (wr_stream_reg[2] == cx_wr_stream_reg[2]);

    a_write_meet :
    assert property (!(meet_group && wr_stream_reg == cx_wr_stream_reg))
    else
      $error(
          "spectrum store sub-bank %0d: extraction and canceller write bank %0d of half %0d",
          c,
          wr_stream_reg,
          cx_wr_half_reg
      );

    a_write_group :
    assert property (!meet_group)
    else
      $error(
          "spectrum store sub-bank %0d: extraction and canceller write one group of half %0d",
          c,
          cx_wr_half_reg
      );
  end

  a_hit_has_read :
  assert property (|group_hit |-> $past(rd_en, 4))
  else $error("spectrum store group hit without a read");

endmodule
