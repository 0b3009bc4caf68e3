`timescale 1ns / 1ps
`include "ipr_defs.vh"

module tb_ctx_table;

  localparam int NRD = 5;
  localparam int NC = `IPR_NCTX;
  localparam int TW = `IPR_TAG_W;
  localparam int CXW = `IPR_CX_W;
  localparam int AXW = `IPR_AX_W;
  localparam int CYCLES = 30000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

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
      .pt_we        (pt_we),
      .pt_addr      (pt_addr),
      .pt_data      (pt_data),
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
    case (p)
      0: return CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_NREP], h[`IPR_CX_FFT_LOG2], h[`IPR_CX_DEC], h[`IPR_CX_NCO],
                      h[`IPR_CX_ARM_T]});
      1: return CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_NREP], h[`IPR_CX_FFT_LOG2]});
      2: return CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_LCODE], h[`IPR_CX_FDM_LOG2], h[`IPR_CX_BIN7], h[`IPR_CX_BIN6],
                      h[`IPR_CX_BIN5], h[`IPR_CX_BIN4], h[`IPR_CX_BIN3], h[`IPR_CX_BIN2], h[`IPR_CX_BIN1],
                      h[`IPR_CX_BIN0]});
      3: return CXW'({h[`IPR_CX_SMASK], h[`IPR_CX_NROOT], h[`IPR_CX_LCODE], h[`IPR_CX_IFFT_LOG2],
                      h[`IPR_CX_FFT_LOG2], h[`IPR_CX_FDM_LOG2], h[`IPR_CX_BIN7], h[`IPR_CX_BIN6], h[`IPR_CX_BIN5],
                      h[`IPR_CX_BIN4], h[`IPR_CX_BIN3], h[`IPR_CX_BIN2], h[`IPR_CX_BIN1], h[`IPR_CX_BIN0]});
      default: return CXW'({h[`IPR_CX_NROOT], h[`IPR_CX_NPRE], h[`IPR_CX_LCODE], h[`IPR_CX_FFT_LOG2],
                            h[`IPR_CX_DEC]});
    endcase
  endfunction

  wire [CXW-1:0] rd_hdr[NRD] = '{
      CXW'(band_rd_hdr), CXW'(window_rd_hdr), CXW'(extract_rd_hdr), CXW'(corr_rd_hdr), CXW'(det_rd_hdr)
  };

  // expected read results of the previous edge
  logic [CXW-1:0] e_hdr[NRD];
  logic [AXW-1:0] e_ax;
  logic e_hdr_ok[NRD], e_ax_ok;
  logic [15:0] e_rt;
  logic [63:0] e_pt;
  logic e_rt_ok, e_pt_ok;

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
    e_rt_ok = 0;
    e_pt_ok = 0;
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
      shadow_act <= {$urandom, $urandom, $urandom, $urandom};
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

      t = random_busy(f);
      rt_we   <= f && $urandom_range(0, 1);
      rt_addr <= {t, 6'($urandom)};
      rt_data <= 16'($urandom);
      pt_we   <= f && $urandom_range(0, 1);
      pt_addr <= {t, 6'($urandom)};
      pt_data <= {$urandom, $urandom};

      for (int p = 0; p < NRD; p++) rd_tag[p] <= TW'($urandom);
      rt_rd_en   <= $urandom_range(0, 1);
      rt_rd_addr <= 10'($urandom);
      pt_rd_en   <= $urandom_range(0, 1);
      pt_rd_addr <= 10'($urandom);
    end
  endtask

  // the tables are memories and take writes in reset as well
  task automatic table_writes();
    if (rt_we) begin
      m_rt[rt_addr] = rt_data;
      m_rt_known[rt_addr] = 1;
    end
    if (pt_we) begin
      m_pt[pt_addr] = pt_data;
      m_pt_known[pt_addr] = 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      table_writes();
      model_reset();
      {wr, rt_we, pt_we, arm_fire, bad_set, cancel_valid, done_set, rel_valid, rt_rd_en, pt_rd_en} <= '0;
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
      if (e_rt_ok) check("rt_rd_data", rt_rd_data, e_rt);
      if (e_pt_ok) check("pt_rd_data", pt_rd_data, e_pt);

      // the arm-time copy is read before this edge
      e_ax = m_ax[rd_tag[4]];
      e_ax_ok = m_ax_known[rd_tag[4]];
      e_rt_ok = rt_rd_en && m_rt_known[rt_rd_addr];
      e_rt = m_rt[rt_rd_addr];
      e_pt_ok = pt_rd_en && m_pt_known[pt_rd_addr];
      e_pt = m_pt[pt_rd_addr];

      // writes and marks of this edge; a cancel's reason wins over a stream mark
      table_writes();
      if (arm_fire) begin
        m_ax[arm_tag] = shadow_act[31:0];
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
    if (first_alloc != 2 || n_rel_alloc == 0) begin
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
