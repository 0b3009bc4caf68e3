module ipr_top_axis_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 7:0] s_axis_rx_tready
);

  localparam logic [11:0] CTRL = 12'h004;
  localparam int SOFT_BIT = 1;
  localparam int RELEASE_CYCLES = 2;

  // soft reset requests seen on the register port
  logic aw_seen;
  logic w_seen;
  logic [11:0] addr_seen;
  logic [31:0] data_seen;
  logic strb_seen;
  logic taken;
  logic soft_req;
  logic soft_held;
  logic b_pending_set;
  logic b_pending_clear;
  int release_count;
  int up_count;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire [11:0] addr_now = aw_fire ? s_axil_awaddr : addr_seen;
  wire [31:0] data_now = w_fire ? s_axil_wdata : data_seen;
  wire strb_now = w_fire ? s_axil_wstrb[0] : strb_seen;
  wire write_taken = (aw_fire || aw_seen) && (w_fire || w_seen) && !taken;
  wire ctrl_write = write_taken && addr_now == CTRL && strb_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_seen <= 1'b0;
      w_seen <= 1'b0;
      taken <= 1'b0;
      soft_req <= 1'b0;
      soft_held <= 1'b0;
      b_pending_set <= 1'b0;
      b_pending_clear <= 1'b0;
      release_count <= 0;
      up_count <= 0;
    end else begin
      if (up_count < 4) up_count <= up_count + 1;
      if (aw_fire) begin
        aw_seen <= 1'b1;
        addr_seen <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_seen <= 1'b1;
        data_seen <= s_axil_wdata;
        strb_seen <= s_axil_wstrb[0];
      end
      if (write_taken) taken <= 1'b1;
      if (s_axil_bvalid && s_axil_bready) begin
        aw_seen <= 1'b0;
        w_seen <= 1'b0;
        taken <= 1'b0;
        if (b_pending_set) soft_held <= 1'b1;
        if (b_pending_clear) release_count <= RELEASE_CYCLES;
        b_pending_set <= 1'b0;
        b_pending_clear <= 1'b0;
      end else if (release_count > 0) begin
        release_count <= release_count - 1;
      end
      if (ctrl_write) begin
        if (data_now[SOFT_BIT]) begin
          soft_req <= 1'b1;
          b_pending_set <= 1'b1;
        end else if (soft_req) begin
          soft_held <= 1'b0;
          b_pending_clear <= 1'b1;
        end
      end
      if (release_count == 1) soft_req <= 1'b0;
    end
  end

  // ready outside reset and soft reset, low once a soft reset is answered
  ready_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_count >= 2 && !soft_req && !ctrl_write |-> &s_axis_rx_tready)
  else begin
    ipr_tb_pkg::errors++;
    $error("axis: TREADY %b low out of reset", s_axis_rx_tready);
  end

  ready_soft :
  assert property (@(posedge clk) disable iff (!rst_n) soft_held |-> s_axis_rx_tready == '0)
  else begin
    ipr_tb_pkg::errors++;
    $error("axis: TREADY %b high in soft reset", s_axis_rx_tready);
  end

endmodule
