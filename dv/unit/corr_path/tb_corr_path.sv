`include "ipr_defs.vh"

module corr_path_bench;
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

  // detector
  wire                     pf_valid;
  reg                      pf_ready = 1'b0;
  wire [           TW-1:0] pf_tag;
  wire [              2:0] pf_fo;
  wire [              5:0] pf_root;
  wire [             11:0] pf_base;
  wire [              3:0] pf_log2n;
  wire [   `IPR_EXP_W-1:0] pf_exp;
  wire [             47:0] pf_sum;
  wire                     pf_last;
  reg                      pf_done = 1'b0;
  reg                      pb_rd_en = 1'b0;
  reg  [             11:0] pb_rd_addr;
  wire [4*`IPR_PROF_W-1:0] pb_rd_data;

  ipr_corr_path dut (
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
      .cr_rd_tag   (cr_rd_tag),
      .cr_rd_hdr   (cr_rd_hdr),
      .rg_req_valid(rg_req_valid),
      .rg_req_ready(rg_req_ready),
      .rg_req_tag  (rg_req_tag),
      .rg_req_root (rg_req_root),
      .rg_req_lcode(rg_req_lcode),
      .rg_valid    (rg_valid),
      .rg_ready    (rg_ready),
      .rg_data     (rg_data),
      .rg_last     (rg_last),
      .pf_valid    (pf_valid),
      .pf_ready    (pf_ready),
      .pf_tag      (pf_tag),
      .pf_fo       (pf_fo),
      .pf_root     (pf_root),
      .pf_base     (pf_base),
      .pf_log2n    (pf_log2n),
      .pf_exp      (pf_exp),
      .pf_sum      (pf_sum),
      .pf_last     (pf_last),
      .pf_done     (pf_done),
      .pb_rd_en    (pb_rd_en),
      .pb_rd_addr  (pb_rd_addr),
      .pb_rd_data  (pb_rd_data)
  );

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
        seed * 131 + tag,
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
  int profiles_checked;

  task automatic wait_for_half(input occasion_t o);
    bit [1:0] needed;
    forever begin
      needed = o.double_half ? 2'b11 : (2'b01 << o.half);
      if ((dut.u_sc_extract.u_corr_extract_chk.busy & needed) == 2'b00) break;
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
    if (rst_n && dut.u_sc_extract.sx_valid) begin
      int tag, s;
      tag = dut.u_sc_extract.sx_tag;
      s   = dut.u_sc_extract.sx_stream;
      for (int f = 0; f < (1 << by_tag[tag].fdm_log2); f++) begin
        check(dut.u_sc_extract.sx_shift[f*5+:5] == corr_ref_shift(tag, f, s), $sformatf(
              "tag %0d stream %0d occasion %0d: shift %0d, expected %0d",
              tag,
              s,
              f,
              dut.u_sc_extract.sx_shift[f*5+:5],
              corr_ref_shift(
                  tag, f, s
              )
              ));
      end
      check($signed(dut.u_sc_extract.sx_exp) == corr_ref_fout_exp(tag, s), "stream exponent");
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

  // detector stub: announcements
  typedef struct {
    int tag;
    int j;
    int base;
    int words;
  } held_t;

  held_t to_read[$];
  held_t to_free[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_ready <= 1'b0;
      to_read.delete();
    end else begin
      if (pf_valid && pf_ready) begin
        profile_t e;
        held_t h;
        if (expected.size() == 0) begin
          check(0, "profile announced beyond the expected ones");
        end else begin
          int nroot, fo, root;
          e = expected.pop_front();
          nroot = by_tag[e.tag].nroot;
          fo = e.j / nroot;
          root = e.j % nroot;
          check(pf_tag == e.tag && pf_fo == fo && pf_root == root, $sformatf(
                "profile tag %0d fo %0d root %0d, expected %0d %0d %0d",
                pf_tag,
                pf_fo,
                pf_root,
                e.tag,
                fo,
                root
                ));
          check(pf_last == (root == nroot - 1 && fo == (1 << by_tag[e.tag].fdm_log2) - 1),
                "pf_last");
          check(pf_log2n == ifft_log2(by_tag[e.tag].lcode), "pf_log2n");
          check($signed(pf_exp) == corr_ref_prof_exp(e.tag, e.j), $sformatf(
                "tag %0d profile %0d: exponent %0d, expected %0d",
                e.tag,
                e.j,
                $signed(
                    pf_exp
                ),
                corr_ref_prof_exp(
                    e.tag, e.j
                )
                ));
          check(pf_sum == corr_ref_prof_sum(e.tag, e.j), $sformatf(
                "tag %0d profile %0d: sum %0d, expected %0d",
                e.tag,
                e.j,
                pf_sum,
                corr_ref_prof_sum(
                    e.tag, e.j
                )
                ));
          h.tag = e.tag;
          h.j = e.j;
          h.base = pf_base;
          h.words = (1 << pf_log2n) / 4;
          to_read.push_back(h);
        end
      end
      pf_ready <= ($urandom_range(99) < 70);
    end
  end

  // detector stub: reads, checked two cycles later
  held_t reading;
  bit reading_active;
  int word;
  bit rd_pipe_valid[3];
  int rd_pipe_word[3];
  held_t rd_pipe_prof[3];
  int release_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_active = 1'b0;
      pb_rd_en <= 1'b0;
      pf_done  <= 1'b0;
      rd_pipe_valid[0] = 1'b0;
      rd_pipe_valid[1] = 1'b0;
      rd_pipe_valid[2] = 1'b0;
      to_free.delete();
      release_wait = 0;
    end else begin
      if (rd_pipe_valid[2]) begin
        held_t p;
        int m;
        p = rd_pipe_prof[2];
        m = p.words * 4;
        for (int q = 0; q < 4; q++) begin
          int unsigned want;
          want = corr_ref_prof_word(p.tag, p.j, q * m / 4 + rd_pipe_word[2]);
          if (pb_rd_data[32*q+:32] != want) begin
            check(0, $sformatf(
                  "tag %0d profile %0d bin %0d: %0d, expected %0d",
                  p.tag,
                  p.j,
                  q * m / 4 + rd_pipe_word[2],
                  pb_rd_data[32*q+:32],
                  want
                  ));
          end
        end
        check(1, "profile word");
        if (rd_pipe_word[2] == p.words - 1) begin
          profiles_checked++;
          to_free.push_back(p);
        end
      end
      rd_pipe_valid[2] = rd_pipe_valid[1];
      rd_pipe_word[2]  = rd_pipe_word[1];
      rd_pipe_prof[2]  = rd_pipe_prof[1];
      rd_pipe_valid[1] = rd_pipe_valid[0];
      rd_pipe_word[1]  = rd_pipe_word[0];
      rd_pipe_prof[1]  = rd_pipe_prof[0];
      rd_pipe_valid[0] = 1'b0;
      pb_rd_en <= 1'b0;
      if (!reading_active && to_read.size() != 0) begin
        reading = to_read.pop_front();
        reading_active = 1'b1;
        word = 0;
      end
      if (reading_active && $urandom_range(99) < 80) begin
        pb_rd_en   <= 1'b1;
        pb_rd_addr <= reading.base + word;
        rd_pipe_valid[0] = 1'b1;
        rd_pipe_word[0]  = word;
        rd_pipe_prof[0]  = reading;
        word++;
        if (word == reading.words) reading_active = 1'b0;
      end
      pf_done <= 1'b0;
      if (to_free.size() != 0) begin
        if (release_wait == 0) begin
          void'(to_free.pop_front());
          pf_done <= 1'b1;
          release_wait = $urandom_range(30);
        end else begin
          release_wait--;
        end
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
    end else if (dut.u_correlator.u_ifft.in_valid && dut.u_correlator.u_ifft.in_ready) begin
      if (dut.u_correlator.u_ifft.in_first && jobs_seen == 0) first_start = cycles;
      if (dut.u_correlator.u_ifft.in_last) begin
        core_jobs[dut.u_correlator.u_ifft.in_meta[20:17]]++;
        jobs_seen++;
        last_end = cycles;
      end
    end
  end

  // T_CL: last input beat of a last-stream job to the announcement of its profile
  localparam int T_CL_BASE = 72;
  longint last_stream_end[$];
  int cl_worst;
  bit announce_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      last_stream_end.delete();
      announce_held = 1'b0;
    end else begin
      if (dut.u_correlator.u_ifft.in_valid && dut.u_correlator.u_ifft.in_ready
          && dut.u_correlator.u_ifft.in_last && dut.u_correlator.u_ifft.in_meta[1])
        last_stream_end.push_back(cycles);
      if (pf_valid && !announce_held && last_stream_end.size() > 0) begin
        automatic int excess = int'(cycles - last_stream_end.pop_front()) - (1 << pf_log2n) / 4;
        if (excess > cl_worst) cl_worst = excess;
      end
      announce_held = pf_valid && !pf_ready;
    end
  end

  // scenario and seed of each test, by name; a macro build runs the same
  int scenario;
  int seed;

  function automatic void pick_test();
    string name;
    if (!$value$plusargs("IPR_TEST=%s", name)) name = "";
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_macro")
      name = name.substr(0, name.len() - 7);
    case (name)
      "corr_path_basic": begin scenario = 0; seed = 11; end
      "corr_path_latency": begin scenario = 1; seed = 12; end
      "corr_path_sizes": begin scenario = 2; seed = 13; end
      "corr_path_fdm": begin scenario = 3; seed = 14; end
      "corr_path_reset": begin scenario = 5; seed = 15; end
      "corr_path_reset_held": begin scenario = 6; seed = 16; end
      "corr_path_core_basic": begin scenario = 0; seed = 31; end
      "corr_path_core_latency": begin scenario = 1; seed = 32; end
      "corr_path_core_sizes": begin scenario = 2; seed = 33; end
      default: begin
        $display("TEST FAILED: no scenario for test '%s'", name);
        $fatal(1, "unknown test");
      end
    endcase
  endfunction

  initial begin
    int total;
    pick_test();
    cycles = 0;
    cl_worst = 0;
    profiles_checked = 0;
    if (scenario == 1) begin
      rg_stall = 0;
      core_refuse = 0;
    end
    reset_dut(5);

    if (scenario == 5) begin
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
    end else if (scenario == 6) begin
      // reset in a clock in which a final word waits for its bank
      bit held;
      checking = 1'b0;
      held = 1'b0;
      setup_scenario(2);
      fork
        run_occasions();
        begin
          repeat (2000) @(posedge clk);
          wait (dut.u_prof_buf.hold_sel_reg != 4'd0);
          held = 1'b1;
        end
      join_any
      disable fork;
      reset_dut(3);
      expected.delete();
      checking = 1'b1;
      check(held, "no final word held before the reset");
      setup_scenario(2);
    end else begin
      setup_scenario(scenario);
    end
    total = expected.size();
    run_occasions();
    wait (profiles_checked == total && to_free.size() == 0);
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
    if (scenario == 1) begin
      longint span;
      span = last_end - first_start + 1;
      $display("transform span %0d clocks for %0d jobs of 64 beats", span,
               jobs_seen);
      check(span <= jobs_seen * 64, $sformatf("gap between transform jobs (span %0d)", span));
      $display("T_CL up to M/4 + %0d clocks, limit M/4 + %0d", cl_worst, T_CL_BASE);
      check(cl_worst <= T_CL_BASE, $sformatf("T_CL of M/4 + %0d clocks", cl_worst));
    end
    $display("%0d checks, %0d errors, %0d profiles", checks, errors, profiles_checked);
    if (errors == 0 && checks > 0 && profiles_checked == total) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_corr_path;
  corr_path_bench bench ();
endmodule
