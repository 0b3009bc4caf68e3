class ipr_tb_write;
  longint unsigned addr;
  int len;
  int size;
  int burst;
  int id;
  bit strb_full;
  bit [127:0] beats[$];
  int resp;
  longint aw_cycle;
  longint b_cycle;
endclass

module ipr_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,

    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  typedef struct {
    longint unsigned addr;
    int len;
    int id;
    longint due;
  } burst_t;

  typedef struct {
    int id;
    int resp;
    longint due;
    ipr_tb_write entry;
  } bresp_t;

  // settings, changed by the tests
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 80;
  int r_gap_pct = 15;
  int r_lat_min = 4;
  int r_lat_max = 60;
  int b_lat_min = 2;
  int b_lat_max = 40;
  bit read_error_at[longint unsigned];
  bit write_error_at[longint unsigned];

  bit [127:0] mem[longint unsigned];
  ipr_tb_write log[$];
  longint cycle = 0;
  int protocol_errors = 0;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  bresp_t b_queue[$];
  bit [127:0] w_data[$];
  bit [15:0] w_strb[$];
  bit w_last_seen[$];
  int r_beat = 0;

  // memory access
  function automatic void write32(longint unsigned addr, int unsigned data);
    bit [127:0] beat = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
    beat[32*addr[3:2]+:32] = data;
    mem[addr>>4] = beat;
  endfunction

  function automatic int unsigned read32(longint unsigned addr);
    bit [127:0] beat = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
    return beat[32*addr[3:2]+:32];
  endfunction

  function automatic void clear_errors();
    read_error_at.delete();
    write_error_at.delete();
  endfunction

  function automatic longint latency(int lo, int hi);
    return cycle + $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      ar_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_last_seen.delete();
      r_beat = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
    end else begin
      // address and data acceptance
      if (arvalid && arready) begin
        automatic burst_t b;
        b.addr = araddr;
        b.len = arlen;
        b.id = arid;
        b.due = latency(r_lat_min, r_lat_max);
        if (arburst != 2'b01 || arsize != 3'd4) begin
          $error("mem: read burst type %0d size %0d at %h", arburst, arsize, araddr);
          protocol_errors++;
        end
        ar_queue.push_back(b);
      end
      if (awvalid && awready) begin
        automatic burst_t b;
        b.addr = awaddr;
        b.len = awlen;
        b.id = awid;
        b.due = cycle;
        if (awburst != 2'b01 || awsize != 3'd4) begin
          $error("mem: write burst type %0d size %0d at %h", awburst, awsize, awaddr);
          protocol_errors++;
        end
        aw_queue.push_back(b);
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_last_seen.push_back(wlast);
      end

      // complete write bursts
      if (aw_queue.size() > 0 && w_data.size() > aw_queue[0].len) begin
        automatic burst_t b = aw_queue.pop_front();
        automatic ipr_tb_write e = new();
        automatic bresp_t r;
        e.addr = b.addr;
        e.len = b.len;
        e.size = 4;
        e.burst = 1;
        e.id = b.id;
        e.strb_full = 1'b1;
        e.aw_cycle = b.due;
        for (int i = 0; i <= b.len; i++) begin
          automatic bit [127:0] d = w_data.pop_front();
          automatic bit [15:0] s = w_strb.pop_front();
          automatic bit l = w_last_seen.pop_front();
          automatic bit [127:0] old = mem.exists((b.addr >> 4) + i) ? mem[(b.addr>>4)+i] : '0;
          if (l != (i == b.len)) begin
            $error("mem: WLAST %0d on beat %0d of %0d at %h", l, i, b.len + 1, b.addr);
            protocol_errors++;
          end
          if (s != 16'hFFFF) e.strb_full = 1'b0;
          for (int k = 0; k < 16; k++) if (s[k]) old[8*k+:8] = d[8*k+:8];
          mem[(b.addr>>4)+i] = old;
          e.beats.push_back(d);
        end
        r.id = b.id;
        r.resp = write_error_at.exists(b.addr) ? SLVERR : OKAY;
        r.due = latency(b_lat_min, b_lat_max);
        if (b_queue.size() > 0 && r.due <= b_queue[$].due) r.due = b_queue[$].due + 1;
        r.entry = e;
        b_queue.push_back(r);
      end

      // write response
      if (bvalid && bready) begin
        automatic bresp_t r = b_queue.pop_front();
        r.entry.resp = r.resp;
        r.entry.b_cycle = cycle;
        log.push_back(r.entry);
      end
      if (b_queue.size() > 0 && b_queue[0].due <= cycle && !(bvalid && !bready)) begin
        bvalid <= 1'b1;
        bid <= b_queue[0].id[3:0];
        bresp <= b_queue[0].resp[1:0];
      end else if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
      end

      // read data
      if (rvalid && rready) begin
        if (rlast) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!(rvalid && !rready)) begin
        if (ar_queue.size() > 0 && ar_queue[0].due <= cycle && !chance(r_gap_pct)) begin
          automatic longint unsigned a = (ar_queue[0].addr >> 4) + r_beat;
          rvalid <= 1'b1;
          rid <= ar_queue[0].id[3:0];
          rdata <= mem.exists(a) ? mem[a] : '0;
          rresp <= read_error_at.exists(a << 4) ? SLVERR : OKAY;
          rlast <= r_beat == ar_queue[0].len;
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end

      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready <= chance(w_ready_pct);
    end
  end

endmodule
