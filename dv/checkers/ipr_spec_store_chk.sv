module ipr_spec_store_chk #(
    parameter int NSUB   = 4,
    parameter int NGROUP = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_en,
    input logic [NGROUP-1:0] group_hit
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

  a_hit_has_read :
  assert property (|group_hit |-> $past(rd_en, 4))
  else $error("spectrum store group hit without a read");

endmodule
