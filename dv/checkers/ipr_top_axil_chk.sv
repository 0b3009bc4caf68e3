module ipr_top_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);

  // open requests, counted from the handshakes
  int aw_open;
  int w_open;
  int ar_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + (s_axil_awvalid && s_axil_awready) - (s_axil_bvalid && s_axil_bready);
      w_open <= w_open + (s_axil_wvalid && s_axil_wready) - (s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + (s_axil_arvalid && s_axil_arready) - (s_axil_rvalid && s_axil_rready);
    end
  end

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else begin
    ipr_tb_pkg::errors++;
    $error("axil: B response dropped or changed before BREADY");
  end

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else begin
    ipr_tb_pkg::errors++;
    $error("axil: R data dropped or changed before RREADY");
  end

  b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> aw_open > 0 && w_open > 0)
  else begin
    ipr_tb_pkg::errors++;
    $error("axil: B response without a write");
  end

  r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open > 0)
  else begin
    ipr_tb_pkg::errors++;
    $error("axil: R data without a read");
  end

  one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 1 && w_open <= 1)
  else begin
    ipr_tb_pkg::errors++;
    $error("axil: more than one write accepted");
  end

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= 1)
  else begin
    ipr_tb_pkg::errors++;
    $error("axil: more than one read accepted");
  end

endmodule
