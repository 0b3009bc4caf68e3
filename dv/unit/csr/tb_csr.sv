`timescale 1ns / 1ps
`include "ipr_defs.vh"

// MODE 0: register traffic with events, 1: commits and strobes, 2: soft reset
module tb_csr #(
    parameter int MODE = 0
);

  localparam int NS = `IPR_NSTREAM;
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // bus
  logic [11:0] awaddr, araddr;
  logic awvalid, wvalid, bready, arvalid, rready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  wire awready, wready, bvalid, arready, rvalid;
  wire [1:0] bresp, rresp;
  wire [31:0] rdata;

  // unit inputs
  logic axi_idle, commit_idle, tm_strobe;
  logic [15:0] st_desc_cons, st_rpt_prod;
  logic st_desc_halt, st_rpt_wait, st_locked;
  logic
      ev_record,
      ev_desc_err,
      ev_write_err,
      ev_drop,
      ev_accept,
      ev_reject,
      ev_timejump,
      ev_strobe_err;
  logic [NS-1:0] ev_stream_err, ev_slip;

  wire irq, core_rst_n, soft_stop, cfg_enable, cfg_qreset;
  wire [39:0] cfg_desc_base, cfg_rpt_base;
  wire [3:0] cfg_desc_size_log2, cfg_rpt_size_log2;
  wire [15:0] cfg_desc_prod, cfg_rpt_cons;
  wire [`IPR_SH_W-1:0] shadow_act;

  ipr_csr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'd0),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_bresp      (bresp),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'd0),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .irq               (irq),
      .core_rst_n        (core_rst_n),
      .soft_stop         (soft_stop),
      .axi_idle          (axi_idle),
      .commit_idle       (commit_idle),
      .tm_strobe         (tm_strobe),
      .cfg_enable        (cfg_enable),
      .cfg_desc_base     (cfg_desc_base),
      .cfg_desc_size_log2(cfg_desc_size_log2),
      .cfg_desc_prod     (cfg_desc_prod),
      .cfg_qreset        (cfg_qreset),
      .cfg_rpt_base      (cfg_rpt_base),
      .cfg_rpt_size_log2 (cfg_rpt_size_log2),
      .cfg_rpt_cons      (cfg_rpt_cons),
      .shadow_act        (shadow_act),
      .st_desc_cons      (st_desc_cons),
      .st_desc_halt      (st_desc_halt),
      .st_rpt_prod       (st_rpt_prod),
      .st_rpt_wait       (st_rpt_wait),
      .st_locked         (st_locked),
      .ev_record         (ev_record),
      .ev_desc_err       (ev_desc_err),
      .ev_write_err      (ev_write_err),
      .ev_stream_err     (ev_stream_err),
      .ev_slip           (ev_slip),
      .ev_drop           (ev_drop),
      .ev_accept         (ev_accept),
      .ev_reject         (ev_reject),
      .ev_timejump       (ev_timejump),
      .ev_strobe_err     (ev_strobe_err)
  );

  // register model, names and layout from the register table
  typedef enum int {
    RW,
    RO,
    W1C
  } access_t;

  int unsigned checks = 0;
  int unsigned n_enter = 0;
  int unsigned n_apply_rest = 0;
  int unsigned errors = 0;

  logic m_enable, m_soft, m_hold, m_idle, m_pend_ab, m_pend_rest, m_qreset, m_irq;
  logic [7:0] m_int_status, m_int_enable;
  logic [31:0] m_desc_base_lo, m_rpt_base_lo;
  logic [7:0] m_desc_base_hi, m_rpt_base_hi;
  logic [3:0] m_desc_size, m_rpt_size;
  logic [15:0] m_desc_prod, m_rpt_cons;
  logic [31:0] m_stage[7];
  logic [31:0] m_act[7];
  logic [31:0] m_cnt[16];
  int m_slip_late;

  localparam NSTAGE = 7;
  localparam GAMMA = 6;
  localparam logic [31:0] STAGE_RESET[NSTAGE] = '{
      32'h0300,
      32'h0A00,
      32'd24576,
      32'd73728,
      32'd0,
      32'd4096,
      32'h006400
  };
  localparam logic [31:0] STAGE_MASK[NSTAGE] = '{
      32'hFFFF,
      32'hFFFF,
      32'hFFFFF,
      32'hFFFFF,
      32'h3FFFF,
      32'hFFFF,
      32'hFFFFFF
  };

  // gamma cases that must be reached
  int unsigned n_gamma_apply = 0;
  int unsigned n_gamma_race = 0;
  int unsigned n_gamma_reset_read = 0;

  task automatic model_reset();
    m_enable = 0;
    m_soft = 0;
    m_hold = 0;
    m_idle = 0;
    m_pend_ab = 0;
    m_pend_rest = 0;
    m_qreset = 0;
    m_irq = 0;
    m_int_status = 0;
    m_int_enable = 0;
    m_desc_base_lo = 0;
    m_rpt_base_lo = 0;
    m_desc_base_hi = 0;
    m_rpt_base_hi = 0;
    m_desc_size = 0;
    m_rpt_size = 0;
    m_desc_prod = 0;
    m_rpt_cons = 0;
    for (int k = 0; k < NSTAGE; k++) begin
      m_stage[k] = STAGE_RESET[k];
      m_act[k]   = STAGE_RESET[k];
    end
    for (int k = 0; k < 16; k++) m_cnt[k] = 0;
    m_slip_late = 0;
  endtask

  function automatic logic [31:0] model_read(input logic [11:0] addr, output logic ok);
    logic [9:0] w;
    w  = addr[11:2];
    ok = 1;
    case (w)
      10'h000: return 32'h4950_5211;
      10'h001: return {28'd0, 1'b0, m_pend_ab | m_pend_rest, m_soft, m_enable};
      10'h002:
      return {
        26'd0,
        m_pend_rest & ~m_pend_ab,
        st_rpt_wait,
        m_pend_ab | m_pend_rest,
        st_locked,
        st_desc_halt,
        m_idle
      };
      10'h003: return {24'd0, m_int_status};
      10'h004: return {24'd0, m_int_enable};
      10'h008: return m_desc_base_lo & 32'hFFFF_FC00;
      10'h009: return {24'd0, m_desc_base_hi};
      10'h00A: return {28'd0, m_desc_size};
      10'h00B: return {16'd0, m_desc_prod};
      10'h00C: return {16'd0, st_desc_cons};
      10'h010: return m_rpt_base_lo & 32'hFFFF_FC00;
      10'h011: return {24'd0, m_rpt_base_hi};
      10'h012: return {28'd0, m_rpt_size};
      10'h013: return {16'd0, st_rpt_prod};
      10'h014: return {16'd0, m_rpt_cons};
      default: begin
        if (w >= 10'h018 && w <= 10'h01E) return m_stage[w-10'h018];
        if (w >= 10'h020 && w <= 10'h026) return m_act[w-10'h020];
        if (w >= 10'h028 && w <= 10'h037) return m_cnt[w-10'h028];
        ok = 0;
        return 0;
      end
    endcase
  endfunction

  function automatic access_t access_of(input logic [11:0] addr, output logic mapped);
    logic ok;
    logic [31:0] unused;
    unused = model_read(addr, ok);
    mapped = ok;
    case (addr[11:2])
      10'h001, 10'h004, 10'h008, 10'h009, 10'h00A, 10'h00B, 10'h010, 10'h011, 10'h012, 10'h014:
      return RW;
      10'h003: return W1C;
      default: return (addr[11:2] >= 10'h018 && addr[11:2] <= 10'h01E) ? RW : RO;
    endcase
  endfunction

  function automatic logic [31:0] merged(input logic [31:0] old_value, input logic [31:0] data,
                                         input logic [3:0] strb);
    logic [31:0] m;
    m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old_value & ~m) | (data & m);
  endfunction

  // stimulus state
  logic [11:0] w_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic w_busy, aw_done, w_done, b_expect_err;
  logic b_wait;
  logic [11:0] r_addr_q;
  logic r_capture;
  logic [31:0] r_expect_q[$];
  logic r_expect_ok_q[$];
  int r_outstanding;

  function automatic logic [11:0] pick_addr();
    int r;
    r = $urandom_range(0, 99);
    if (MODE == 1 && r < 60) return 12'h060 + 4 * $urandom_range(0, NSTAGE - 1);
    if (MODE == 1 && r < 70) return 12'h080 + 4 * $urandom_range(0, NSTAGE - 1);
    if (MODE == 1 && r < 80) return 12'h004;
    if (MODE == 2 && r < 30) return 12'h004;
    if (r < 5) return 12'h000 + 4 * $urandom_range(0, 1023);
    if (r < 10) return {10'($urandom_range(0, 1023)), 2'($urandom_range(0, 3))};
    return 4 * $urandom_range(0, 'h3F);
  endfunction

  function automatic logic [31:0] pick_data(input logic [11:0] addr);
    logic [31:0] d;
    d = $urandom;
    if (addr[11:2] == 10'h001) begin
      d[3:0] = 4'($urandom_range(0, 15));
      if (MODE != 2 && $urandom_range(0, 9) != 0) d[1] = 1'b0;
      if (MODE == 2) d[1] = ($urandom_range(0, 1) == 1);
    end
    return d;
  endfunction

  // write applied by the model at the edge where the unit raises bvalid
  task automatic model_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    logic mapped;
    access_t acc;
    logic [31:0] md;
    int k;
    acc = access_of(addr, mapped);
    b_expect_err = !mapped || acc == RO;
    if (b_expect_err) return;
    md = merged(0, data, strb);
    case (addr[11:2])
      10'h001: begin
        logic [31:0] c;
        c = merged({30'd0, m_soft, m_enable}, data, strb);
        m_enable = c[0];
        m_soft = c[1];
        if (md[2]) begin
          m_pend_ab   = 1;
          m_pend_rest = 1;
        end
        m_qreset = md[3];
        if (!c[1]) begin
          m_hold = 0;
          m_idle = 0;
        end
      end
      10'h003: m_int_status = m_int_status & ~md[7:0];
      10'h004: m_int_enable = merged({24'd0, m_int_enable}, data, strb);
      10'h008: m_desc_base_lo = merged(m_desc_base_lo, data, strb);
      10'h009: m_desc_base_hi = merged({24'd0, m_desc_base_hi}, data, strb);
      10'h00A: m_desc_size = merged({28'd0, m_desc_size}, data, strb);
      10'h00B: m_desc_prod = merged({16'd0, m_desc_prod}, data, strb);
      10'h010: m_rpt_base_lo = merged(m_rpt_base_lo, data, strb);
      10'h011: m_rpt_base_hi = merged({24'd0, m_rpt_base_hi}, data, strb);
      10'h012: m_rpt_size = merged({28'd0, m_rpt_size}, data, strb);
      10'h014: m_rpt_cons = merged({16'd0, m_rpt_cons}, data, strb);
      default: begin
        k = addr[11:2] - 10'h018;
        m_stage[k] = merged(m_stage[k], data, strb) & STAGE_MASK[k];
      end
    endcase
  endtask

  task automatic check(input string what, input logic [127:0] got, input logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0h, expected %0h at %0t", what, got, want, $time);
    end
  endtask

  // one model step per clock, on the values presented before the edge
  logic in_reset;
  logic rst_read_gamma = 1'b0;
  always @(posedge clk) begin
    logic [31:0] snap;
    logic snap_ok;
    logic write_now;
    logic [7:0] ev;
    logic [31:0] st0[NSTAGE];
    logic pab, prest, enter, commit_w;
    logic [31:0] ctrl_bits;
    if (!rst_n) begin
      model_reset();
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;

      // outputs of the previous edge
      check("core_rst_n", core_rst_n, !m_hold);
      check("soft_stop", soft_stop, m_soft);
      check("cfg_enable", cfg_enable, m_enable);
      check("cfg_qreset", cfg_qreset, m_qreset);
      check("cfg_desc_base", cfg_desc_base, {m_desc_base_hi, m_desc_base_lo[31:10], 10'd0});
      check("cfg_desc_size", cfg_desc_size_log2, m_desc_size);
      check("cfg_desc_prod", cfg_desc_prod, m_desc_prod);
      check("cfg_rpt_base", cfg_rpt_base, {m_rpt_base_hi, m_rpt_base_lo[31:10], 10'd0});
      check("cfg_rpt_size", cfg_rpt_size_log2, m_rpt_size);
      check("cfg_rpt_cons", cfg_rpt_cons, m_rpt_cons);
      check("shadow_act", shadow_act, {
            m_act[5][15:0],
            m_act[4][17:0],
            m_act[3][19:0],
            m_act[2][19:0],
            m_act[GAMMA][23:0],
            m_act[1][15:0],
            m_act[0][15:0]
            });
      check("irq", irq, m_irq);

      // read data captured one cycle after the address handshake
      if (r_capture) begin
        snap = model_read(r_addr_q, snap_ok);
        r_expect_q.push_back(snap);
        r_expect_ok_q.push_back(snap_ok);
      end
      r_capture <= arvalid && arready;
      if (arvalid && arready) r_addr_q <= araddr;
      if (rvalid && rready) begin
        logic [31:0] e;
        logic eok;
        if (rst_read_gamma && r_expect_q.size() != 0) begin
          check("GAMMA after reset", rdata, STAGE_RESET[GAMMA]);
          n_gamma_reset_read++;
        end
        rst_read_gamma <= 1'b0;
        if (r_expect_q.size() == 0) begin
          errors++;
          $error("read data without a request");
        end else begin
          e   = r_expect_q.pop_front();
          eok = r_expect_ok_q.pop_front();
          check($sformatf("rdata"), rdata, e);
          check("rresp", rresp, eok ? 2'b00 : 2'b10);
        end
      end
      if (bvalid && bready) begin
        check("bresp", bresp, b_expect_err ? 2'b10 : 2'b00);
      end

      // state updates of this edge, from the values held before it
      m_irq = |(m_int_status & m_int_enable);
      m_qreset = 0;
      for (int k = 0; k < NSTAGE; k++) st0[k] = m_stage[k];
      pab = m_pend_ab;
      prest = m_pend_rest;
      enter = m_soft && !m_hold && axi_idle;
      write_now = aw_done && w_done && !b_wait;
      ctrl_bits = merged({30'd0, m_soft, m_enable}, w_data_q, w_strb_q);
      commit_w = write_now && w_addr_q[11:2] == 10'h001 && merged(0, w_data_q, w_strb_q) & 32'h4;
      if (write_now && w_addr_q[11:2] == 10'h001 && !ctrl_bits[1]) enter = 0;
      ev = {
        ev_timejump,
        ev_reject,
        ev_drop,
        |ev_slip,
        |ev_stream_err,
        ev_write_err,
        ev_desc_err,
        ev_record
      };
      if (write_now) model_write(w_addr_q, w_data_q, w_strb_q);
      m_int_status = m_int_status | ev;

      // a commit pending before a strobe applies; one written with it waits
      if (tm_strobe && pab) begin
        m_act[0] = st0[0];
        m_act[1] = st0[1];
        if (m_act[GAMMA] != st0[GAMMA]) n_gamma_apply++;
        m_act[GAMMA] = st0[GAMMA];
        if (write_now && w_addr_q[11:2] == 10'h01E) n_gamma_race++;
        if (!commit_w) m_pend_ab = 0;
      end
      if (tm_strobe && prest && commit_idle) begin
        for (int k = 2; k < 6; k++) m_act[k] = st0[k];
        if (!commit_w) m_pend_rest = 0;
        n_apply_rest++;
      end

      // soft reset entry
      if (enter) begin
        n_enter++;
        m_hold = 1;
        m_idle = 1;
        m_desc_prod = 0;
        m_rpt_cons = 0;
      end

      // counters
      m_cnt[0] += ev_accept;
      m_cnt[1] += ev_reject;
      m_cnt[2] += ev_record;
      m_cnt[3] += ev_drop;
      m_cnt[4] += ev_write_err;
      m_cnt[5] += m_slip_late;
      m_slip_late = $countones(ev_slip);
      m_cnt[6] += ev_timejump;
      m_cnt[7] += ev_strobe_err;
      for (int s = 0; s < NS; s++) m_cnt[8+s] += ev_stream_err[s];

      if (write_now) b_wait <= 1'b1;
      if (bvalid && bready) b_wait <= 1'b0;
    end
  end

  // bus and event stimulus, driven after each edge
  int   cyc;
  logic pend_commit_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 0;
      wvalid  <= 0;
      arvalid <= 0;
      bready  <= 0;
      rready  <= 0;
      w_busy  <= 0;
      aw_done <= 0;
      w_done  <= 0;
      b_wait  <= 0;
      r_outstanding = 0;
      r_capture <= 0;
      r_expect_q.delete();
      r_expect_ok_q.delete();
      {ev_record, ev_desc_err, ev_write_err, ev_drop, ev_accept, ev_reject, ev_timejump, ev_strobe_err} <= 0;
      ev_stream_err <= 0;
      ev_slip <= 0;
      tm_strobe <= 0;
    end else begin
      // write channels
      if (awvalid && awready) begin
        awvalid <= 0;
        aw_done <= 1;
      end
      if (wvalid && wready) begin
        wvalid <= 0;
        w_done <= 1;
      end
      if (bvalid && bready) begin
        w_busy  <= 0;
        aw_done <= 0;
        w_done  <= 0;
      end
      if (!w_busy && $urandom_range(0, 3) == 0) begin
        logic [11:0] a;
        a = pick_addr();
        w_addr_q <= a;
        w_data_q <= pick_data(a);
        w_strb_q <= ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
        w_busy   <= 1;
      end
      if (w_busy && !aw_done && !awvalid && $urandom_range(0, 2) == 0) begin
        awvalid <= 1;
        awaddr  <= w_addr_q;
      end
      if (w_busy && !w_done && !wvalid && $urandom_range(0, 2) == 0) begin
        wvalid <= 1;
        wdata  <= w_data_q;
        wstrb  <= w_strb_q;
      end
      bready <= ($urandom_range(0, 3) != 0);

      // read channels
      if (arvalid && arready) arvalid <= 0;
      if (!arvalid && $urandom_range(0, 2) == 0) begin
        arvalid <= 1;
        araddr  <= pick_addr();
      end
      rready <= ($urandom_range(0, 3) != 0);

      // events and unit status
      ev_record <= ($urandom_range(0, 7) == 0);
      ev_desc_err <= ($urandom_range(0, 63) == 0);
      ev_write_err <= ($urandom_range(0, 63) == 0);
      ev_drop <= ($urandom_range(0, 31) == 0);
      ev_accept <= ($urandom_range(0, 7) == 0);
      ev_reject <= ($urandom_range(0, 15) == 0);
      ev_timejump <= ($urandom_range(0, 63) == 0);
      ev_strobe_err <= ($urandom_range(0, 63) == 0);
      ev_stream_err <= ($urandom_range(0, 7) == 0) ? NS'($urandom) : '0;
      ev_slip <= ($urandom_range(0, 7) == 0) ? NS'($urandom) : '0;
      // a strobe is placed on the edge that takes a cancellation level write
      // while a commit is pending, half of the time, so that the write at the
      // applying strobe is reached with any seed
      if (MODE == 1 && m_pend_ab && w_busy && w_addr_q[11:2] == 10'h01E &&
          (aw_done || (awvalid && awready)) && (w_done || (wvalid && wready)) &&
          !(aw_done && w_done) && !b_wait)
        tm_strobe <= ($urandom_range(0, 1) == 0);
      else tm_strobe <= ($urandom_range(0, (MODE == 1) ? 15 : 63) == 0);
      if ($urandom_range(0, 15) == 0) commit_idle <= $urandom_range(0, 1);
      if ($urandom_range(0, 15) == 0) axi_idle <= ($urandom_range(0, 2) != 0);
      if ($urandom_range(0, 7) == 0) st_desc_cons <= 16'($urandom);
      if ($urandom_range(0, 7) == 0) st_rpt_prod <= 16'($urandom);
      st_desc_halt <= $urandom_range(0, 1);
      st_rpt_wait <= $urandom_range(0, 1);
      st_locked <= $urandom_range(0, 1);
    end
  end

  // reset, reset in mid-traffic, access in the first cycle after reset
  int first_reads = 0;
  initial begin
    commit_idle = 1;
    axi_idle = 1;
    st_desc_cons = 0;
    st_rpt_prod = 0;
    st_desc_halt = 0;
    st_rpt_wait = 0;
    st_locked = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    // drain
    repeat (50) @(posedge clk);
    if (first_reads == 0) begin
      errors++;
      $error("no access was made in the first cycle after reset");
    end
    $display("soft reset entries: %0d, full commits: %0d", n_enter, n_apply_rest);
    $display("gamma applied: %0d, with a gamma write at the strobe: %0d, read after reset: %0d",
             n_gamma_apply, n_gamma_race, n_gamma_reset_read);
    if ((MODE == 1 && (n_apply_rest == 0 || n_gamma_apply == 0 || n_gamma_race == 0))
        || (MODE == 2 && n_enter == 0) || n_gamma_reset_read == 0) begin
      errors++;
      $error("the scenario of this mode was never reached");
    end
    if (checks > 0 && errors == 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $display("checks: %0d, errors: %0d", checks, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // force a read of a reset value right after each reset release
  logic rst_n_prev = 1'b0;
  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (rst_n && !rst_n_prev && arvalid) first_reads++;
  end
  always @(negedge clk) begin
    if (rst_n && !rst_n_prev) begin
      arvalid = 1'b1;
      araddr = (first_reads == 0) ? 12'h060 : 12'h078;
      rst_read_gamma = (first_reads != 0);
    end
  end

  // cycle watchdog
  initial begin
    repeat (CYCLES + 2000) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog expired");
    $finish;
  end

endmodule

module tb_csr_regs;
  tb_csr #(.MODE(0)) u_tb ();
endmodule

module tb_csr_commit;
  tb_csr #(.MODE(1)) u_tb ();
endmodule

module tb_csr_soft_reset;
  tb_csr #(.MODE(2)) u_tb ();
endmodule
