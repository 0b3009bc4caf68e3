module ipr_ctrl_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        core_rst_n,
    input logic        soft_stop,
    input logic        cfg_qreset
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // responses held until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // one access of each kind at a time
  a_one_read :
  assert property (s_axil_rvalid |-> !s_axil_arready);
  a_one_write :
  assert property (s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  // resets and pulses
  a_core_rst :
  assert property (@(posedge clk) !rst_n |-> !core_rst_n);
  a_hold_needs_stop :
  assert property (rst_n && !core_rst_n |-> soft_stop);
  a_qreset_pulse :
  assert property (cfg_qreset |=> !cfg_qreset);

endmodule

bind ipr_csr ipr_ctrl_csr_chk u_ctrl_csr_chk (.*);
