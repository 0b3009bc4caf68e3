module tb_det_model;

  import "DPI-C" function int det_model_selftest();

  logic clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    int failed;
    @(posedge clk);
    failed = det_model_selftest();
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("detector model self-test: %0d failed", failed);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
