`include "ipr_defs.vh"

module correlator_bench #(
    parameter int SCENARIO = 0,
    parameter int SEED = 1,
    parameter int HOLD = 0
);
  int detector_hold = HOLD;
  import corr_tb_pkg::*;

  localparam int TW = `IPR_TAG_W;
  localparam int CXW = `IPR_CX_W;
  localparam int WATCHDOG = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // forward transform output
  reg                         fout_valid = 1'b0;
  reg  [8*`IPR_FFT_OUT_W-1:0] fout_data;
  reg  [    4*`IPR_BIN_W-1:0] fout_bin;
  reg                         fout_first;
  reg                         fout_last;
  reg  [              TW-1:0] fout_tag;
  reg  [                 2:0] fout_stream;
  reg  [                 3:0] fout_log2n;
  reg  [      `IPR_EXP_W-1:0] fout_exp;

  // context table
  wire [              TW-1:0] sc_rd_tag;
  reg  [             CXW-1:0] sc_rd_hdr;
  wire [              TW-1:0] cr_rd_tag;
  reg  [             CXW-1:0] cr_rd_hdr;
  reg  [             CXW-1:0] header            [16];

  always @(posedge clk) begin
    sc_rd_hdr <= header[sc_rd_tag];
    cr_rd_hdr <= header[cr_rd_tag];
  end

  // root generator
  wire                     rg_req_valid;
  reg                      rg_req_ready = 1'b0;
  wire [           TW-1:0] rg_req_tag;
  wire [              5:0] rg_req_root;
  wire [              1:0] rg_req_lcode;
  reg                      rg_valid = 1'b0;
  wire                     rg_ready;
  reg  [8*`IPR_ROOT_W-1:0] rg_data;
  reg                      rg_last;

  wire [      3:0] st_wr_en;
  wire [      3:0] st_wr_half;
  wire [      2:0] st_wr_stream;
  wire [     39:0] st_wr_addr;
  wire [   4*36-1:0] st_wr_data;
  wire             st_rd_en;
  wire             st_rd_half;
  wire [      2:0] st_rd_stream;
  wire [      9:0] st_rd_addr;
  wire [   4*36-1:0] st_rd_data;
  wire             sx_valid;
  wire [   TW-1:0] sx_tag;
  wire [      2:0] sx_stream;
  wire             sx_half;
  wire             sx_double;
  wire             sx_first;
  wire [     39:0] sx_shift;
  wire [      7:0] sx_exp;
  wire             rel_valid;
  wire             rel_half;
  wire             rel_double;
  wire             rsv_valid;
  wire [     31:0] rsv_mask;
  reg  [     31:0] pb_busy = 32'd0;
  wire             ix_valid;
  wire             ix_last;
  wire             ix_last_stream;

  ipr_sc_extract u_sc_extract (
      .clk         (clk),
      .rst_n       (rst_n),
      .fout_valid  (fout_valid),
      .fout_data   (fout_data),
      .fout_bin    (fout_bin),
      .fout_first  (fout_first),
      .fout_last   (fout_last),
      .fout_tag    (fout_tag),
      .fout_stream (fout_stream),
      .fout_log2n  (fout_log2n),
      .fout_exp    (fout_exp),
      .sc_rd_tag   (sc_rd_tag),
      .sc_rd_hdr   (sc_rd_hdr),
      .st_wr_en    (st_wr_en),
      .st_wr_half  (st_wr_half),
      .st_wr_stream(st_wr_stream),
      .st_wr_addr  (st_wr_addr),
      .st_wr_data  (st_wr_data),
      .sx_valid    (sx_valid),
      .sx_tag      (sx_tag),
      .sx_stream   (sx_stream),
      .sx_half     (sx_half),
      .sx_double   (sx_double),
      .sx_first    (sx_first),
      .sx_shift    (sx_shift),
      .sx_exp      (sx_exp),
      .rel_valid   (rel_valid),
      .rel_half    (rel_half),
      .rel_double  (rel_double)
  );

  ipr_spec_store u_spec_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (st_wr_en),
      .wr_half  (st_wr_half),
      .wr_stream(st_wr_stream),
      .wr_addr  (st_wr_addr),
      .wr_data  (st_wr_data),
      .cx_wr_en    (4'd0),
      .cx_wr_half  (1'b0),
      .cx_wr_stream(3'd0),
      .cx_wr_addr  ({4 * `IPR_SPEC_ADDR_W{1'b0}}),
      .cx_wr_data  ({8 * `IPR_FFT_OUT_W{1'b0}}),
      .rd_en    (st_rd_en),
      .rd_half  (st_rd_half),
      .rd_stream(st_rd_stream),
      .rd_addr  (st_rd_addr),
      .rd_data  (st_rd_data)
  );

  ipr_corr_store_chk u_store_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (st_wr_en),
      .wr_half  (st_wr_half),
      .wr_stream(st_wr_stream),
      .wr_addr  (st_wr_addr),
      .rd_en    (st_rd_en),
      .rd_half  (st_rd_half),
      .rd_stream(st_rd_stream),
      .rd_addr  (st_rd_addr)
  );

  ipr_correlator u_correlator (
      .clk            (clk),
      .rst_n          (rst_n),
      .sx_valid       (sx_valid),
      .sx_tag         (sx_tag),
      .sx_stream      (sx_stream),
      .sx_half        (sx_half),
      .sx_double      (sx_double),
      .sx_first       (sx_first),
      .sx_shift       (sx_shift),
      .sx_exp         (sx_exp),
      .rel_valid      (rel_valid),
      .rel_half       (rel_half),
      .rel_double     (rel_double),
      .cf_valid       (),
      .cf_tag         (),
      .cx_sh_valid    (1'b0),
      .cx_sh_tag      (4'd0),
      .cx_sh_fo       (3'd0),
      .cx_sh_stream   (3'd0),
      .cx_sh_value    (5'd0),
      .cx_done_valid  (1'b0),
      .cx_done_tag    (4'd0),
      .cr_rd_tag      (cr_rd_tag),
      .cr_rd_hdr      (cr_rd_hdr),
      .st_rd_en       (st_rd_en),
      .st_rd_half     (st_rd_half),
      .st_rd_stream   (st_rd_stream),
      .st_rd_addr     (st_rd_addr),
      .st_rd_data     (st_rd_data),
      .rg_req_valid   (rg_req_valid),
      .rg_req_ready   (rg_req_ready),
      .rg_req_tag     (rg_req_tag),
      .rg_req_root    (rg_req_root),
      .rg_req_lcode   (rg_req_lcode),
      .rg_valid       (rg_valid),
      .rg_ready       (rg_ready),
      .rg_data        (rg_data),
      .rg_last        (rg_last),
      .pb_busy        (pb_busy),
      .rsv_valid      (rsv_valid),
      .rsv_mask       (rsv_mask),
      .ix_valid       (ix_valid),
      .ix_data        (),
      .ix_index       (),
      .ix_first       (),
      .ix_last        (ix_last),
      .ix_log2n       (),
      .ix_exp         (),
      .ix_tag         (),
      .ix_fo          (),
      .ix_root        (),
      .ix_slot        (),
      .ix_first_stream(),
      .ix_last_stream (ix_last_stream),
      .ix_pf_last     (),
      .ix_pass        ()
  );

  // final storage held by a slow detector: blocks claimed at issue are
  // released in claim order, a while after their profile has come out
  int profiles_checked;
  bit [31:0] claims[$];
  int finished;
  int hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      claims.delete();
      pb_busy <= 32'd0;
      finished = 0;
      hold = 0;
    end else begin
      bit [31:0] set_mask, clear_mask;
      set_mask = rsv_valid ? rsv_mask : 32'd0;
      clear_mask = 32'd0;
      if (rsv_valid) claims.push_back(rsv_mask);
      if (ix_valid && ix_last && ix_last_stream) finished++;
      if (finished != 0 && claims.size() != 0) begin
        if (hold == 0) begin
          clear_mask = claims.pop_front();
          finished--;
          profiles_checked++;
          hold = detector_hold;
        end else begin
          hold--;
        end
      end
      pb_busy <= (pb_busy & ~clear_mask) | set_mask;
    end
  end

  // occasions of the scenario
  typedef struct {
    int tag;
    int lcode;
    int fdm_log2;
    int log2n;
    int smask;
    int nroot;
    int first_bins[8];
    int half;
    int double_half;
  } occasion_t;

  // store halves as admission assigns them
  int next_half = 0;

  occasion_t occasions[$];
  occasion_t by_tag[16];

  function automatic void add_occasion(input int tag, input int lcode, input int fdm_log2,
                                       input int log2n, input int smask, input int nroot,
                                       input int first_bin, input int spacing);
    occasion_t o;
    logic [CXW-1:0] h;
    o.tag = tag;
    o.lcode = lcode;
    o.fdm_log2 = fdm_log2;
    o.log2n = log2n;
    o.smask = smask;
    o.nroot = nroot;
    for (int f = 0; f < 8; f++) o.first_bins[f] = first_bin + f * spacing;
    void'(corr_ref_setup(
        tag,
        SEED * 131 + tag,
        lcode,
        fdm_log2,
        log2n,
        smask,
        nroot,
        o.first_bins[0],
        o.first_bins[1],
        o.first_bins[2],
        o.first_bins[3],
        o.first_bins[4],
        o.first_bins[5],
        o.first_bins[6],
        o.first_bins[7]
    ));
    void'(corr_ref_compute(tag));
    h = '0;
    o.double_half = (((seq_len(lcode) + 3) / 4 + 1) << fdm_log2) > 844;
    o.half = o.double_half ? 0 : next_half;
    next_half = o.double_half ? 0 : 1 - next_half;
    h[`IPR_CX_HALF] = o.half;
    h[`IPR_CX_DOUBLE] = o.double_half;
    h[`IPR_CX_LCODE] = lcode;
    h[`IPR_CX_FDM_LOG2] = fdm_log2;
    h[`IPR_CX_SMASK] = smask;
    h[`IPR_CX_NROOT] = nroot;
    h[`IPR_CX_FFT_LOG2] = log2n;
    h[`IPR_CX_IFFT_LOG2] = ifft_log2(lcode);
    h[`IPR_CX_BIN0] = o.first_bins[0];
    h[`IPR_CX_BIN1] = o.first_bins[1];
    h[`IPR_CX_BIN2] = o.first_bins[2];
    h[`IPR_CX_BIN3] = o.first_bins[3];
    h[`IPR_CX_BIN4] = o.first_bins[4];
    h[`IPR_CX_BIN5] = o.first_bins[5];
    h[`IPR_CX_BIN6] = o.first_bins[6];
    h[`IPR_CX_BIN7] = o.first_bins[7];
    header[tag] = h;
    by_tag[tag] = o;
    occasions.push_back(o);
  endfunction

  // expected profiles in announcement order
  typedef struct {
    int tag;
    int j;
  } profile_t;

  profile_t expected[$];

  task automatic wait_for_half(input occasion_t o);
    bit [1:0] needed;
    forever begin
      needed = o.double_half ? 2'b11 : (2'b01 << o.half);
      if ((u_sc_extract.u_corr_extract_chk.busy & needed) == 2'b00) break;
      @(negedge clk);
    end
  endtask

  // forward transform jobs, bit-reversed quarter columns
  // inputs change on the falling edge with blocking assignments. verilator commits the
  // nonblocking writes of a waiting task once per statement in source order, which keeps
  // only the last lane of a loop and lets the closing fout_valid <= 0 hide the next stream.
  task automatic drive_occasion(input occasion_t o);
    int n;
    int kq;
    n = 1 << o.log2n;

    // the schedule never hands over an occasion before its store half is free
    wait_for_half(o);
    for (int s = 0; s < 8; s++) begin
      if (!o.smask[s]) continue;
      repeat ($urandom_range(20)) @(negedge clk);
      for (int t = 0; t < n / 4; t++) begin
        kq = bitrev(t, o.log2n - 2);
        if ($urandom_range(99) < 5) begin
          fout_valid = 1'b0;
          @(negedge clk);
        end
        fout_valid  = 1'b1;
        fout_first  = (t == 0);
        fout_last   = (t == n / 4 - 1);
        fout_tag    = o.tag;
        fout_stream = s;
        fout_log2n  = o.log2n;
        fout_exp    = corr_ref_fout_exp(o.tag, s);
        for (int q = 0; q < 4; q++) begin
          int bin;
          bin = q * n / 4 + kq;
          fout_bin[q*13+:13] = bin;
          fout_data[2*q*18+:18] = corr_ref_fout_i(o.tag, s, bin);
          fout_data[(2*q+1)*18+:18] = corr_ref_fout_q(o.tag, s, bin);
        end
        @(negedge clk);
      end
      fout_valid = 1'b0;
    end
  endtask

  // shifts and exponents announced by the extraction
  always @(posedge clk) begin
    if (rst_n && u_sc_extract.sx_valid) begin
      int tag, s;
      tag = u_sc_extract.sx_tag;
      s   = u_sc_extract.sx_stream;
      for (int f = 0; f < (1 << by_tag[tag].fdm_log2); f++) begin
        check(u_sc_extract.sx_shift[f*5+:5] == corr_ref_shift(tag, f, s), $sformatf(
              "tag %0d stream %0d occasion %0d: shift %0d, expected %0d",
              tag,
              s,
              f,
              u_sc_extract.sx_shift[f*5+:5],
              corr_ref_shift(
                  tag, f, s
              )
              ));
      end
      check($signed(u_sc_extract.sx_exp) == corr_ref_fout_exp(tag, s), "stream exponent");
    end
  end

  // root generator stub
  typedef struct {
    int tag;
    int root;
    int lcode;
  } request_t;

  request_t requests[$];
  request_t current;
  bit streaming;
  int rg_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      requests.delete();
      streaming = 1'b0;
      rg_valid     <= 1'b0;
      rg_req_ready <= 1'b0;
    end else begin
      if (rg_req_valid && rg_req_ready) begin
        request_t r;
        r.tag   = rg_req_tag;
        r.root  = rg_req_root;
        r.lcode = rg_req_lcode;
        check(r.lcode == by_tag[r.tag].lcode, "root request length code");
        requests.push_back(r);
      end
      rg_req_ready <= ($urandom_range(99) >= rg_stall);
      if (rg_valid && rg_ready) begin
        rg_beat++;
        if (rg_beat == (seq_len(current.lcode) + 3) / 4) streaming = 1'b0;
      end
      if (!streaming && requests.size() != 0) begin
        current   = requests.pop_front();
        rg_beat   = 0;
        streaming = 1'b1;
      end
      if (rg_valid && !rg_ready) begin
        rg_valid <= 1'b1;
      end else if (streaming && $urandom_range(99) >= rg_stall) begin
        rg_valid <= 1'b1;
        rg_last  <= (rg_beat == (seq_len(current.lcode) + 3) / 4 - 1);
        for (int j = 0; j < 4; j++) begin
          rg_data[32*j+:16]    <= corr_ref_root_i(current.tag, current.root, 4 * rg_beat + j);
          rg_data[32*j+16+:16] <= corr_ref_root_q(current.tag, current.root, 4 * rg_beat + j);
        end
      end else begin
        rg_valid <= 1'b0;
      end
    end
  end

  // scenarios
  task automatic setup_scenario(input int which);
    occasions.delete();
    case (which)
      // one occasion, a few streams and roots
      0: add_occasion(1, 0, 1, 11, 8'b1011_0010, 3, -300, 211);
      // the latency case: L = 139, FDM 8, eight streams, four roots, no stalls
      1: add_occasion(2, 0, 3, 11, 8'hFF, 4, -620, 150);
      // back-to-back occasions of every size, with a double-half occasion
      2: begin
        add_occasion(3, 2, 3, 13, 8'b0000_0101, 2, -3400, 845);
        add_occasion(4, 3, 1, 12, 8'b1000_0001, 3, -1300, 1300);
        add_occasion(5, 1, 2, 12, 8'b0001_0000, 1, -1500, 700);
        add_occasion(6, 0, 0, 11, 8'b0100_0000, 5, 17, 0);
        add_occasion(7, 3, 2, 13, 8'b0000_0011, 1, -2900, 1400);
      end
      // FDM 1 to 8 and several masks, L = 139
      3: begin
        add_occasion(8, 0, 0, 11, 8'b0000_0001, 2, -70, 0);
        add_occasion(9, 0, 1, 12, 8'b1000_0000, 7, 5, 301);
        add_occasion(10, 0, 2, 11, 8'b0110_0110, 9, -801, 402);
        add_occasion(11, 0, 3, 13, 8'b1111_1110, 5, -3000, 750);
      end
      default: add_occasion(12, 1, 2, 12, 8'b0011_1100, 2, -1200, 600);
    endcase
    foreach (occasions[i]) begin
      for (int j = 0; j < corr_ref_nprof(occasions[i].tag); j++) begin
        profile_t p;
        p.tag = occasions[i].tag;
        p.j   = j;
        expected.push_back(p);
      end
    end
  endtask

  task automatic run_occasions();
    foreach (occasions[i]) drive_occasion(occasions[i]);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    next_half = 0;
    fout_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  longint cycles;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d profiles of %0d checked", profiles_checked,
             profiles_checked + expected.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  // transform jobs seen at the core input
  int core_jobs[16];
  int jobs_seen;
  longint first_start;
  longint last_end;
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (core_jobs[i]) core_jobs[i] = 0;
      jobs_seen = 0;
    end else if (u_correlator.u_ifft.in_valid && u_correlator.u_ifft.in_ready) begin
      if (u_correlator.u_ifft.in_first && jobs_seen == 0) first_start = cycles;
      if (u_correlator.u_ifft.in_last) begin
        core_jobs[u_correlator.u_ifft.in_meta[20:17]]++;
        jobs_seen++;
        last_end = cycles;
      end
    end
  end

  initial begin
    int total;
    cycles = 0;
    profiles_checked = 0;
    if (SCENARIO == 1) begin
      rg_stall = 0;
      core_refuse = 0;
    end
    reset_dut(5);

    if (SCENARIO == 5) begin
      // reset in the middle of an occasion, then a clean run
      checking = 1'b0;
      setup_scenario(4);
      fork
        run_occasions();
        repeat (900) @(negedge clk);
      join_any
      disable fork;
      reset_dut(3);
      expected.delete();
      checking = 1'b1;
      setup_scenario(2);
    end else begin
      setup_scenario(SCENARIO);
    end
    total = expected.size();
    run_occasions();
    wait (profiles_checked == total);
    repeat (50) @(negedge clk);

    // every job of the model seen once
    foreach (occasions[i]) begin
      check(core_jobs[occasions[i].tag] == corr_ref_njob(occasions[i].tag),
            $sformatf(
            "tag %0d: %0d transform jobs, expected %0d",
            occasions[i].tag,
            core_jobs[occasions[i].tag],
            corr_ref_njob(
                occasions[i].tag
            )
            ));
    end
    if (SCENARIO == 1) begin
      longint span;
      span = last_end - first_start + 1;
      $display("transform span %0d clocks for %0d jobs of 64 beats", span,
               jobs_seen);
      check(span <= jobs_seen * 64, $sformatf("gap between transform jobs (span %0d)", span));
    end
    $display("%0d checks, %0d errors, %0d profiles", checks, errors, profiles_checked);
    if (errors == 0 && checks > 0 && profiles_checked == total) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_correlator_slow_detector;
  correlator_bench #(.SCENARIO(2), .SEED(21), .HOLD(300)) bench ();
endmodule

module tb_correlator_latency;
  correlator_bench #(.SCENARIO(1), .SEED(22), .HOLD(0)) bench ();
endmodule
