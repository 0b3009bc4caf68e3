module ipr_top_reset_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic       m_axi_awvalid,
    input logic       m_axi_wvalid,
    input logic       m_axi_bready,
    input logic       m_axi_arvalid,
    input logic       m_axi_rready,
    input logic [7:0] s_axis_rx_tready
);

  wire any_handshake_out = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
      s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid ||
      m_axi_rready || |s_axis_rx_tready;

  // the first edge in reset clears the outputs, so they are checked from the next one
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !any_handshake_out)
  else begin
    ipr_tb_pkg::errors++;
    $error("reset: output high in reset (axil aw w b ar r %b%b%b%b%b, axi aw w b ar r %b%b%b%b%b, tready %b)",
           s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
           m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
           s_axis_rx_tready);
  end

endmodule
