`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_ctx_table;

  localparam int NRD = 6;
  localparam int NC = `IPR_NCTX;
  localparam int TW = `IPR_TAG_W;
  localparam int CXW = `IPR_CX_W;
  localparam int AXW = `IPR_AX_W;
  localparam int CYCLES = 30000;
  localparam int RT_LAT = 2;
  localparam int PT_LAT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic rt_flush, pt_flush;
  logic wr, rt_we, pt_we, arm_fire, bad_set, cancel_valid, done_set, rel_valid, rt_rd_en, pt_rd_en;
  logic [TW-1:0] wr_tag, arm_tag, bad_tag, cancel_tag, done_tag, rel_tag;
  logic [CXW-1:0] wr_hdr;
  logic [9:0] rt_addr, pt_addr, rt_rd_addr, pt_rd_addr;
  logic [15:0] rt_data;
  logic [63:0] pt_data;
  logic [3:0] cancel_reason;
  logic [`IPR_SH_W-1:0] shadow_act;
  logic [TW-1:0] rd_tag[NRD];

  wire free_valid, all_free;
  wire [TW-1:0] free_tag;
  wire [`IPR_HB_W-1:0] band_rd_hdr;
  wire [`IPR_HW_W-1:0] window_rd_hdr;
  wire [`IPR_HS_W-1:0] extract_rd_hdr;
  wire [`IPR_HC_W-1:0] corr_rd_hdr;
  wire [`IPR_HD_W-1:0] det_rd_hdr;
  wire [AXW-1:0] det_rd_ax;
  wire [`IPR_HX_W-1:0] cx_rd_hdr;
  wire [15:0] rt_rd_data;
  wire [63:0] pt_rd_data;
  wire [NC-1:0] st_done, st_bad;
  wire [NC*4-1:0] st_reason;

  ipr_ctx_table dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .free_valid   (free_valid),
      .free_tag     (free_tag),
      .all_free     (all_free),
      .wr           (wr),
      .wr_tag       (wr_tag),
      .wr_hdr       (wr_hdr),
      .rt_we        (rt_we),
      .rt_addr      (rt_addr),
      .rt_data      (rt_data),
      .rt_flush     (rt_flush),
      .pt_we        (pt_we),
      .pt_addr      (pt_addr),
      .pt_data      (pt_data),
      .pt_flush     (pt_flush),
      .arm_fire     (arm_fire),
      .arm_tag      (arm_tag),
      .shadow_act   (shadow_act),
      .bad_set      (bad_set),
      .bad_tag      (bad_tag),
      .cancel_valid (cancel_valid),
      .cancel_tag   (cancel_tag),
      .cancel_reason(cancel_reason),
      .done_set     (done_set),
      .done_tag     (done_tag),
      .rel_valid    (rel_valid),
      .rel_tag      (rel_tag),
      .band_rd_tag   (rd_tag[0]),
      .band_rd_hdr   (band_rd_hdr),
      .window_rd_tag (rd_tag[1]),
      .window_rd_hdr (window_rd_hdr),
      .extract_rd_tag(rd_tag[2]),
      .extract_rd_hdr(extract_rd_hdr),
      .corr_rd_tag   (rd_tag[3]),
      .corr_rd_hdr   (corr_rd_hdr),
      .det_rd_tag    (rd_tag[4]),
      .det_rd_hdr    (det_rd_hdr),
      .det_rd_ax     (det_rd_ax),
      .cx_rd_tag     (rd_tag[5]),
      .cx_rd_hdr     (cx_rd_hdr),
      .rt_rd_en     (rt_rd_en),
      .rt_rd_addr   (rt_rd_addr),
      .rt_rd_data   (rt_rd_data),
      .pt_rd_en     (pt_rd_en),
      .pt_rd_addr   (pt_rd_addr),
      .pt_rd_data   (pt_rd_data),
      .st_done      (st_done),
      .st_bad       (st_bad),
      .st_reason    (st_reason)
  );

  // behavioural model
  logic [NC-1:0] m_busy, m_done, m_bad, m_armed;
  logic [3:0] m_reason[NC];
  logic [CXW-1:0] m_hdr[NC];
  logic [AXW-1:0] m_ax[NC];
  logic [15:0] m_rt[1024];
  logic [63:0] m_pt[1024];
  logic [NC-1:0] m_hdr_known, m_ax_known;
  logic m_rt_known[1024];
  logic m_pt_known[1024];

  // the fields of every read port, as listed for its reader
  function automatic logic [CXW-1:0] port_fields(int p, logic [CXW-1:0] h);
    logic [CXW-1:0] r;
    r = '0;
    case (p)
      0: return CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_NREP], h[`IPR_CX_FFT_LOG2], h[`IPR_CX_DEC], h[`IPR_CX_NCO],
                      h[`IPR_CX_ARM_T]});
      1: return CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_NREP], h[`IPR_CX_FFT_LOG2]});
      2: begin
        r = CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_LCODE], h[`IPR_CX_FDM_LOG2], h[`IPR_CX_BIN7], h[`IPR_CX_BIN6],
                  h[`IPR_CX_BIN5], h[`IPR_CX_BIN4], h[`IPR_CX_BIN3], h[`IPR_CX_BIN2], h[`IPR_CX_BIN1],
                  h[`IPR_CX_BIN0]});
        r[`IPR_HS_HALF] = h[`IPR_CX_HALF];
        r[`IPR_HS_DOUBLE] = h[`IPR_CX_DOUBLE];
        return r;
      end
      3: begin
        r = CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_NROOT], h[`IPR_CX_LCODE], h[`IPR_CX_IFFT_LOG2],
                  h[`IPR_CX_FFT_LOG2], h[`IPR_CX_FDM_LOG2], h[`IPR_CX_BIN7], h[`IPR_CX_BIN6], h[`IPR_CX_BIN5],
                  h[`IPR_CX_BIN4], h[`IPR_CX_BIN3], h[`IPR_CX_BIN2], h[`IPR_CX_BIN1], h[`IPR_CX_BIN0]});
        r[`IPR_HC_K] = h[`IPR_CX_K];
        return r;
      end
      4: begin
        r = CXW'({h[`IPR_CX_NROOT], h[`IPR_CX_NPRE], h[`IPR_CX_LCODE], h[`IPR_CX_FFT_LOG2], h[`IPR_CX_DEC]});
        r[`IPR_HD_K] = h[`IPR_CX_K];
        return r;
      end
      default: begin
        r[`IPR_HX_BINS] = h[`IPR_CX_BINS];
        r[`IPR_HX_FDM_LOG2] = h[`IPR_CX_FDM_LOG2];
        r[`IPR_HX_LCODE] = h[`IPR_CX_LCODE];
        r[`IPR_HX_IFFT_LOG2] = h[`IPR_CX_IFFT_LOG2];
        r[`IPR_HX_SMASK] = h[`IPR_CX_SMASK];
        r[`IPR_HX_K] = h[`IPR_CX_K];
        r[`IPR_HX_HALF] = h[`IPR_CX_HALF];
        r[`IPR_HX_DOUBLE] = h[`IPR_CX_DOUBLE];
        r[`IPR_HX_FFT_LOG2] = h[`IPR_CX_FFT_LOG2];
        return r;
      end
    endcase
  endfunction

  wire [CXW-1:0] rd_hdr[NRD] = '{
      CXW'(band_rd_hdr),
      CXW'(window_rd_hdr),
      CXW'(extract_rd_hdr),
      CXW'(corr_rd_hdr),
      CXW'(det_rd_hdr),
      CXW'(cx_rd_hdr)
  };

  // expected read results of the previous edge
  logic [CXW-1:0] e_hdr[NRD];
  logic [AXW-1:0] e_ax;
  logic e_hdr_ok[NRD], e_ax_ok;
  logic [15:0] e_rt[1:RT_LAT];
  logic [63:0] e_pt[1:PT_LAT];
  logic e_rt_ok[1:RT_LAT];
  logic e_pt_ok[1:PT_LAT];
  int unsigned n_rt_reads = 0, n_pt_reads = 0;

  int unsigned checks = 0, errors = 0;
  int unsigned n_alloc = 0, n_rel_alloc = 0;

  task automatic check(input string what, input logic [511:0] got, input logic [511:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0h, expected %0h at %0t", what, got, want, $time);
    end
  endtask

  function automatic int lowest_free();
    for (int k = 0; k < NC; k++) if (!m_busy[k]) return k;
    return -1;
  endfunction

  task automatic model_reset();
    m_busy = '0;
    m_armed = '0;
    m_done = '0;
    m_bad = '0;
    m_hdr_known = '0;
    m_ax_known = '0;
    for (int k = 0; k < NC; k++) m_reason[k] = 0;
    for (int k = 0; k < NRD; k++) e_hdr_ok[k] = 0;
    e_ax_ok = 0;
    for (int k = 1; k <= RT_LAT; k++) e_rt_ok[k] = 0;
    for (int k = 1; k <= PT_LAT; k++) e_pt_ok[k] = 0;
  endtask

  // stimulus for the next cycle from the model state after this edge
  int fill_bias;
  task automatic drive_next();
    logic f;
    logic [TW-1:0] t;
    begin
      if ($urandom_range(0, 999) == 0) fill_bias <= $urandom_range(0, 2);

      // allocation of the offered tag, computed by the model after this edge
      wr <= 0;
      rel_valid <= 0;
      if (lowest_free() >= 0 && $urandom_range(
              0, 9
          ) < (fill_bias == 0 ? 2 : (fill_bias == 1 ? 5 : 8))) begin
        wr <= 1;
        wr_tag <= TW'(lowest_free());
        wr_hdr <= random_hdr();
      end
      t = random_busy(f);
      if (f && $urandom_range(0, 9) < (fill_bias == 2 ? 2 : 5)) begin
        rel_valid <= 1;
        rel_tag   <= t;
      end

      t = random_busy(f);
      arm_fire <= f && ($urandom_range(0, 3) == 0);
      arm_tag <= t;
      shadow_act <= `IPR_SH_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
      t = random_busy(f);
      bad_set <= f && ($urandom_range(0, 5) == 0);
      bad_tag <= t;
      if ($urandom_range(0, 3) == 0) begin
        t = random_busy(f);
      end
      cancel_valid <= f && ($urandom_range(0, 7) == 0);
      cancel_tag <= t;
      cancel_reason <= 4'($urandom_range(1, 8));
      t = random_busy(f);
      done_set <= f && ($urandom_range(0, 5) == 0);
      done_tag <= t;

      for (int p = 0; p < NRD; p++) rd_tag[p] <= TW'($urandom);
      table_next();
    end
  endtask

  // table traffic
  // Every write run fills the slots of one tag from slot 0 and flushes an odd
  // count. Reads keep off the tag of the current run, and a run starts four
  // clocks after its tag is chosen, so no read of it is still in flight.
  logic [TW-1:0] w_tag[2], w_prev_tag[2];
  int w_len[2], w_slot[2], w_wait[2];
  logic w_flush_due[2];
  int rt_idle, pt_run_left, pt_idle;
  logic [9:0] pt_run_addr;

  task automatic write_run_start(int x);
    w_prev_tag[x] = w_tag[x];
    w_tag[x] = TW'($urandom);
    w_len[x] = $urandom_range(1, 64);
    w_slot[x] = 0;
    w_wait[x] = 4 + $urandom_range(0, 3);
    w_flush_due[x] = 0;
  endtask

  // the next tag is chosen only after the last write or flush is driven
  task automatic write_step(int x, output logic we, output logic [9:0] addr, output logic flush);
    we = 0;
    flush = 0;
    addr = '0;
    if (w_flush_due[x]) begin
      flush = 1;
      w_flush_due[x] = 0;
    end else if (w_slot[x] == w_len[x]) begin
      write_run_start(x);
    end else if (w_wait[x] > 0) begin
      w_wait[x]--;
    end else if ($urandom_range(0, 3) != 0) begin
      we = 1;
      addr = {w_tag[x], 6'(w_slot[x])};
      w_slot[x]++;
      if (w_slot[x] == w_len[x] && w_len[x] % 2 == 1) w_flush_due[x] = 1;
    end
  endtask

  task automatic table_next();
    logic we, flush;
    logic [9:0] addr;
    logic [TW-1:0] t;

    write_step(0, we, addr, flush);
    rt_we <= we;
    rt_addr <= addr;
    rt_data <= 16'($urandom);
    rt_flush <= flush;
    write_step(1, we, addr, flush);
    pt_we <= we;
    pt_addr <= addr;
    pt_data <= {$urandom, $urandom};
    pt_flush <= flush;

    // single root reads, at most one every second clock
    rt_rd_en <= 0;
    t = TW'($urandom);
    if (rt_idle > 0) begin
      rt_idle--;
    end else if (t != w_tag[0] && $urandom_range(0, 1)) begin
      rt_rd_en <= 1;
      rt_rd_addr <= {t, 6'($urandom)};
      rt_idle = 1 + $urandom_range(0, 1);
    end

    // ascending preamble runs from any slot, three idle clocks between runs
    pt_rd_en <= 0;
    if (pt_run_left > 0 && pt_run_addr[9:6] != w_tag[1]) begin
      pt_rd_en <= 1;
      pt_rd_addr <= pt_run_addr;
      pt_run_left--;
      if (pt_run_addr[5:0] == 6'd63) pt_run_left = 0;
      pt_run_addr++;
      if (pt_run_left == 0) pt_idle = 3 + $urandom_range(0, 2);
    end else if (pt_run_left > 0) begin
      pt_run_left = 0;
      pt_idle = 3;
    end else if (pt_idle > 0) begin
      pt_idle--;
    end else if ($urandom_range(0, 1)) begin
      pt_run_addr = 10'($urandom);
      pt_run_left = $urandom_range(1, 12);
    end
  endtask

  task automatic table_reset();
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < 64; k++) begin
        if (x == 0) begin
          m_rt_known[{w_tag[0], 6'(k)}] = 0;
          m_rt_known[{w_prev_tag[0], 6'(k)}] = 0;
        end else begin
          m_pt_known[{w_tag[1], 6'(k)}] = 0;
          m_pt_known[{w_prev_tag[1], 6'(k)}] = 0;
        end
      end
      write_run_start(x);
    end
    rt_idle = 0;
    pt_run_left = 0;
    pt_idle = 3;
  endtask

  // a flush zeroes the upper word of the open row
  logic [9:0] rt_last_addr, pt_last_addr;

  task automatic table_writes();
    if (rt_we) begin
      m_rt[rt_addr] = rt_data;
      m_rt_known[rt_addr] = 1;
      rt_last_addr = rt_addr;
    end else if (rt_flush) begin
      m_rt[rt_last_addr+1] = '0;
      m_rt_known[rt_last_addr+1] = 1;
    end
    if (pt_we) begin
      m_pt[pt_addr] = pt_data;
      m_pt_known[pt_addr] = 1;
      pt_last_addr = pt_addr;
    end else if (pt_flush) begin
      m_pt[pt_last_addr+1] = '0;
      m_pt_known[pt_last_addr+1] = 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // writes in reset and rows still buffered are lost
      table_reset();
      model_reset();
      {wr, rt_we, pt_we, arm_fire, bad_set, cancel_valid, done_set, rel_valid, rt_rd_en, pt_rd_en} <= '0;
      {rt_flush, pt_flush} <= '0;
    end else begin
      int lf;

      // outputs of the previous edge
      lf = lowest_free();
      check("free_valid", free_valid, lf >= 0);
      if (lf >= 0) check("free_tag", free_tag, lf);
      check("all_free", all_free, m_busy == '0);
      check("st_done", st_done, m_done);
      check("st_bad", st_bad, m_bad);
      for (int k = 0; k < NC; k++)
      check($sformatf("st_reason[%0d]", k), st_reason[4*k+:4], m_reason[k]);
      for (int p = 0; p < NRD; p++) begin
        if (e_hdr_ok[p]) check($sformatf("rd_hdr[%0d]", p), rd_hdr[p], e_hdr[p]);
      end
      if (e_ax_ok) check("det_rd_ax", det_rd_ax, e_ax);
      if (e_rt_ok[RT_LAT]) begin
        check("rt_rd_data", rt_rd_data, e_rt[RT_LAT]);
        n_rt_reads++;
      end
      if (e_pt_ok[PT_LAT]) begin
        check("pt_rd_data", pt_rd_data, e_pt[PT_LAT]);
        n_pt_reads++;
      end

      // the arm-time copy is read before this edge
      e_ax = m_ax[rd_tag[4]];
      e_ax_ok = m_ax_known[rd_tag[4]];
      for (int k = RT_LAT; k > 1; k--) begin
        e_rt_ok[k] = e_rt_ok[k-1];
        e_rt[k] = e_rt[k-1];
      end
      for (int k = PT_LAT; k > 1; k--) begin
        e_pt_ok[k] = e_pt_ok[k-1];
        e_pt[k] = e_pt[k-1];
      end
      e_rt_ok[1] = rt_rd_en && m_rt_known[rt_rd_addr];
      e_rt[1] = m_rt[rt_rd_addr];
      e_pt_ok[1] = pt_rd_en && m_pt_known[pt_rd_addr];
      e_pt[1] = m_pt[pt_rd_addr];

      // writes and marks of this edge; a cancel's reason wins over a stream mark
      table_writes();
      if (arm_fire) begin
        m_ax[arm_tag][`IPR_AX_ALPHA] = shadow_act[`IPR_SH_ALPHA];
        m_ax[arm_tag][`IPR_AX_BETA] = shadow_act[`IPR_SH_BETA];
        m_ax[arm_tag][`IPR_AX_GAMMA] = shadow_act[`IPR_SH_GAMMA];
        m_ax_known[arm_tag] = 1;
        m_armed[arm_tag] = 1;
      end
      if (cancel_valid) begin
        if (!m_bad[cancel_tag]) m_reason[cancel_tag] = cancel_reason;
        m_bad[cancel_tag]  = 1;
        m_done[cancel_tag] = 1;
      end
      if (bad_set && !(cancel_valid && cancel_tag == bad_tag) && m_armed[bad_tag]) begin
        if (!m_bad[bad_tag]) m_reason[bad_tag] = `IPR_RR_STREAM;
        m_bad[bad_tag] = 1;
      end
      if (done_set) m_done[done_tag] = 1;
      if (rel_valid) begin
        m_armed[rel_tag] = 0;
        m_busy[rel_tag] = 0;
        m_done[rel_tag] = 0;
        m_bad[rel_tag] = 0;
        m_reason[rel_tag] = 0;
      end
      if (wr) begin
        if (rel_valid) n_rel_alloc++;
        n_alloc++;
        m_busy[wr_tag] = 1;
        m_armed[wr_tag] = 0;
        m_done[wr_tag] = 0;
        m_bad[wr_tag] = 0;
        m_reason[wr_tag] = 0;
        m_hdr[wr_tag] = wr_hdr;
        m_hdr_known[wr_tag] = 1;
      end

      // headers are read after the allocation of this edge
      for (int p = 0; p < NRD; p++) begin
        e_hdr[p] = port_fields(p, m_hdr[rd_tag[p]]);
        e_hdr_ok[p] = m_hdr_known[rd_tag[p]];
      end

      drive_next();
    end
  end

  function automatic logic [TW-1:0] random_busy(output logic found);
    int start;
    start = $urandom_range(0, NC - 1);
    found = 0;
    for (int k = 0; k < NC; k++) begin
      if (m_busy[(start+k)%NC]) begin
        found = 1;
        return TW'((start + k) % NC);
      end
    end
    return '0;
  endfunction

  function automatic logic [CXW-1:0] random_hdr();
    logic [CXW-1:0] h;
    for (int k = 0; k < CXW; k += 32) h[k+:32] = $urandom;
    return h;
  endfunction

  // reset, reset in mid-traffic, allocation in the first cycle after reset
  int   first_alloc = 0;
  logic rst_n_prev = 1'b0;
  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (rst_n && !rst_n_prev && wr) first_alloc++;
  end
  always @(negedge clk) begin
    if (rst_n && !rst_n_prev) begin
      wr = 1'b1;
      wr_tag = '0;
      wr_hdr = random_hdr();
      for (int p = 0; p < NRD; p++) rd_tag[p] = '0;
    end
  end

  initial begin
    fill_bias = 1;
    for (int x = 0; x < 2; x++) begin
      w_tag[x] = '0;
      write_run_start(x);
    end
    rt_idle = 0;
    pt_run_left = 0;
    pt_idle = 0;
    for (int k = 0; k < 1024; k++) begin
      m_rt_known[k] = 0;
      m_pt_known[k] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("allocations: %0d, with a release in the same cycle: %0d", n_alloc, n_rel_alloc);
    $display("table reads compared: root %0d, preamble %0d", n_rt_reads, n_pt_reads);
    if (dut.u_root.u_ram_pair_chk.failures != 0 || dut.u_pre.u_ram_pair_chk.failures != 0) begin
      errors++;
      $error("table wrapper checker failures");
    end
    if (first_alloc != 2 || n_rel_alloc == 0 || n_rt_reads < CYCLES / 20 || n_pt_reads < CYCLES / 20) begin
      errors++;
      $error("scenario not reached");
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

  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog expired");
    $finish;
  end

endmodule
