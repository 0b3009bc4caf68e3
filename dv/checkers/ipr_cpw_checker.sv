module ipr_cpw_checker (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bx_valid_reg,
    input logic [5:0] bx_stream_reg,
    input logic [23:0] bank_clash,
    input logic [1:0] job_count_reg,
    input logic [3:0] out_count_reg,
    input logic fin_valid,
    input logic fin_ready,
    input logic [143:0] fin_data,
    input logic fin_first,
    input logic fin_last
);

  int failures = 0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); no_bank_clash :
  assert property (bank_clash == '0)
  else begin
    failures++;
    $error("no_bank_clash");
  end
  lanes_distinct :
  assert property (&bx_valid_reg |-> bx_stream_reg[2:0] != bx_stream_reg[5:3])
  else begin
    failures++;
    $error("lanes_distinct");
  end
  job_queue_bound :
  assert property (job_count_reg <= 2)
  else begin
    failures++;
    $error("job_queue_bound");
  end
  out_queue_bound :
  assert property (out_count_reg <= 8)
  else begin
    failures++;
    $error("out_queue_bound");
  end
  fin_held :
  assert property (fin_valid && !fin_ready |=> fin_valid && $stable(
      fin_data
  ) && $stable(
      fin_first
  ) && $stable(
      fin_last
  ))
  else begin
    failures++;
    $error("fin_held");
  end

endmodule

bind ipr_cp_window ipr_cpw_checker u_cpw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bx_valid_reg(bx_valid_reg),
    .bx_stream_reg(bx_stream_reg),
    .bank_clash(bank_clash),
    .job_count_reg(job_count_reg),
    .out_count_reg(out_count_reg),
    .fin_valid(fin_valid),
    .fin_ready(fin_ready),
    .fin_data(fin_data),
    .fin_first(fin_first),
    .fin_last(fin_last)
);

module ipr_cpw_stream_checker (
    input logic clk,
    input logic rst_n,
    input logic op_valid_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the write-back reuses the operation registers three cycles on
  op_spacing :
  assert property (op_valid_reg |-> ##1 !op_valid_reg ##1 !op_valid_reg ##1 !op_valid_reg)
  else $error("op_spacing");

endmodule

bind ipr_cpw_stream ipr_cpw_stream_checker u_stream_checker (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_reg(op_valid_reg)
);
