module ipr_top_axi_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_rlast
);

  localparam int DESC_LEN = 43;
  localparam int REC_LEN = 33;
  localparam int MAX_OPEN = 2;

  int ar_open;
  int aw_open;
  int w_beat;
  int w_bursts;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_open <= 0;
      aw_open <= 0;
      w_beat <= 0;
      w_bursts <= 0;
    end else begin
      ar_open <= ar_open + ar_fire - r_end;
      aw_open <= aw_open + aw_fire - b_fire;
      if (w_fire) w_beat <= m_axi_wlast ? 0 : w_beat + 1;
      w_bursts <= w_bursts + (w_fire && m_axi_wlast) - b_fire;
    end
  end

  // valid held until ready, payload stable
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
      $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst) &&
      $stable(m_axi_awid))
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: AW dropped or changed before AWREADY");
  end

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: W dropped or changed before WREADY");
  end

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) &&
      $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst) &&
      $stable(m_axi_arid))
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: AR dropped or changed before ARREADY");
  end

  // burst shapes
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen == DESC_LEN && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: descriptor read len %0d size %0d burst %0d", m_axi_arlen, m_axi_arsize,
           m_axi_arburst);
  end

  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen == REC_LEN && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: record write len %0d size %0d burst %0d", m_axi_awlen, m_axi_awsize,
           m_axi_awburst);
  end

  w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: record beat without every strobe");
  end

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wlast == (w_beat == REC_LEN))
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: WLAST %0d on beat %0d", m_axi_wlast, w_beat);
  end

  // no 4 KB crossing
  ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd16 <= 13'd4096)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: read burst at %h crosses 4 KB", m_axi_araddr);
  end

  aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd16 <= 13'd4096)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: write burst at %h crosses 4 KB", m_axi_awaddr);
  end

  // outstanding bursts
  ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= MAX_OPEN)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: %0d descriptor reads outstanding", ar_open);
  end

  aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= MAX_OPEN && w_bursts <= MAX_OPEN)
  else begin
    ipr_tb_pkg::errors++;
    $error("axi: %0d record writes outstanding", aw_open);
  end

endmodule
