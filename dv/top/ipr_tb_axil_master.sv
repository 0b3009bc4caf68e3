module ipr_tb_axil_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  int max_delay = 3;
  bit busy_write = 0;
  bit busy_read = 0;
  int timeouts = 0;

  localparam int TIMEOUT = 2000;

  // the tasks set the next values and trigger drive, so that every nonblocking write of
  // the bus is in one process: Verilator copies a task into each of its callers, and
  // a nonblocking write inside a task gave each copy an update check at every clock edge
  logic [11:0] awaddr_next = '0;
  logic awvalid_next = 1'b0;
  logic [31:0] wdata_next = '0;
  logic [3:0] wstrb_next = '0;
  logic wvalid_next = 1'b0;
  logic bready_next = 1'b0;
  logic [11:0] araddr_next = '0;
  logic arvalid_next = 1'b0;
  logic rready_next = 1'b0;
  event drive;

  initial begin
    awaddr = '0;
    awprot = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arprot = '0;
    arvalid = 1'b0;
    rready = 1'b0;
  end

  always @(drive) begin
    awaddr <= awaddr_next;
    awvalid <= awvalid_next;
    wdata <= wdata_next;
    wstrb <= wstrb_next;
    wvalid <= wvalid_next;
    bready <= bready_next;
    araddr <= araddr_next;
    arvalid <= arvalid_next;
    rready <= rready_next;
  end

  // a reset abandons the open transaction
  task automatic abandon();
    awvalid_next = 1'b0;
    wvalid_next = 1'b0;
    bready_next = 1'b0;
    arvalid_next = 1'b0;
    rready_next = 1'b0;
    ->drive;
    busy_write = 0;
    busy_read = 0;
  endtask

  task automatic idle(int n);
    repeat (n) @(posedge clk);
  endtask

  // write, address and data in random order
  task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                       output bit [1:0] resp, input bit no_delay = 0);
    int aw_delay = no_delay ? 0 : $urandom_range(max_delay, 0);
    int w_delay = no_delay ? 0 : $urandom_range(max_delay, 0);
    bit aw_done = 0;
    bit w_done = 0;
    int waited = 0;
    while (busy_write) @(posedge clk);
    busy_write = 1;
    resp = 2'b11;
    if (!no_delay) @(posedge clk);
    while (!(aw_done && w_done)) begin
      if (!aw_done) begin
        if (aw_delay == 0) begin
          awvalid_next = 1'b1;
          awaddr_next = addr;
        end else aw_delay--;
      end
      if (!w_done) begin
        if (w_delay == 0) begin
          wvalid_next = 1'b1;
          wdata_next = data;
          wstrb_next = strb;
        end else w_delay--;
      end
      ->drive;
      @(posedge clk);
      if (!rst_n) begin
        abandon();
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid_next = 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid_next = 1'b0;
      end
      if (++waited > TIMEOUT) begin
        $error("axil: write %h got no address or data handshake", addr);
        timeouts++;
        break;
      end
    end
    bready_next = 1'b1;
    ->drive;
    waited = 0;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        abandon();
        return;
      end
      if (++waited > TIMEOUT) begin
        $error("axil: write %h got no response", addr);
        timeouts++;
        break;
      end
    end while (!bvalid);
    resp = bresp;
    bready_next = 1'b0;
    ->drive;
    busy_write = 0;
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                      input bit no_delay = 0);
    int waited = 0;
    while (busy_read) @(posedge clk);
    busy_read = 1;
    data = '0;
    resp = 2'b11;
    if (!no_delay) repeat ($urandom_range(max_delay, 1)) @(posedge clk);
    arvalid_next = 1'b1;
    araddr_next = addr;
    ->drive;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        abandon();
        return;
      end
      if (++waited > TIMEOUT) begin
        $error("axil: read %h got no address handshake", addr);
        timeouts++;
        break;
      end
    end while (!arready);
    arvalid_next = 1'b0;
    rready_next = 1'b1;
    ->drive;
    waited = 0;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        abandon();
        return;
      end
      if (++waited > TIMEOUT) begin
        $error("axil: read %h got no data", addr);
        timeouts++;
        break;
      end
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    rready_next = 1'b0;
    ->drive;
    busy_read = 0;
  endtask

endmodule
