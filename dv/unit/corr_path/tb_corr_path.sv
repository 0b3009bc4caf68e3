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

  // canceller
  wire                          cf_valid;
  wire [                TW-1:0] cf_tag;
  reg                           cx_sh_valid = 1'b0;
  reg  [                TW-1:0] cx_sh_tag;
  reg  [                   2:0] cx_sh_fo;
  reg  [                   2:0] cx_sh_stream;
  reg  [                   4:0] cx_sh_value;
  reg                           cx_done_valid = 1'b0;
  reg  [                TW-1:0] cx_done_tag;
  reg                           cx_rd_en = 1'b0;
  reg                           cx_rd_half;
  reg  [                   2:0] cx_rd_stream;
  reg  [                   9:0] cx_rd_addr;
  wire [4*2*`IPR_FFT_OUT_W-1:0] cx_rd_data;
  reg  [                   3:0] cx_wr_en = 4'd0;
  reg                           cx_wr_half;
  reg  [                   2:0] cx_wr_stream;
  reg  [                4*10-1:0] cx_wr_addr;
  reg  [4*2*`IPR_FFT_OUT_W-1:0] cx_wr_data;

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
  wire                     pf_pass;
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
      .cf_valid    (cf_valid),
      .cf_tag      (cf_tag),
      .cx_sh_valid (cx_sh_valid),
      .cx_sh_tag   (cx_sh_tag),
      .cx_sh_fo    (cx_sh_fo),
      .cx_sh_stream(cx_sh_stream),
      .cx_sh_value (cx_sh_value),
      .cx_done_valid(cx_done_valid),
      .cx_done_tag (cx_done_tag),
      .cx_rd_en    (cx_rd_en),
      .cx_rd_half  (cx_rd_half),
      .cx_rd_stream(cx_rd_stream),
      .cx_rd_addr  (cx_rd_addr),
      .cx_rd_data  (cx_rd_data),
      .cx_wr_en    (cx_wr_en),
      .cx_wr_half  (cx_wr_half),
      .cx_wr_stream(cx_wr_stream),
      .cx_wr_addr  (cx_wr_addr),
      .cx_wr_data  (cx_wr_data),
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
      .pf_pass     (pf_pass),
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
    int k;
  } occasion_t;

  // K of the occasions added next; the model keeps the second search of tag t under t + 8
  int occasion_k = 0;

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
    o.k = occasion_k;
    h[`IPR_CX_K] = o.k;
    if (o.k > 0) void'(corr_ref_clone(tag, tag + 8));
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
    int pass;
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
          int nroot, fo, root, mt;
          e = expected.pop_front();
          mt = e.pass ? e.tag + 8 : e.tag;
          if (!e.pass) first_announced[e.tag]++;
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
          check(pf_pass == e.pass, $sformatf("tag %0d profile %0d: pass %0d, expected %0d", e.tag,
                                              e.j, pf_pass, e.pass));
          check($signed(pf_exp) == corr_ref_prof_exp(mt, e.j), $sformatf(
                "tag %0d profile %0d: exponent %0d, expected %0d",
                e.tag,
                e.j,
                $signed(
                    pf_exp
                ),
                corr_ref_prof_exp(
                    mt, e.j
                )
                ));
          check(pf_sum == corr_ref_prof_sum(mt, e.j), $sformatf(
                "tag %0d profile %0d: sum %0d, expected %0d",
                e.tag,
                e.j,
                pf_sum,
                corr_ref_prof_sum(
                    mt, e.j
                )
                ));
          h.tag = mt;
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

  // canceller stand-in: it answers the cf pulse with reads, new words, new
  // shifts and done, and the model takes the same changes for the second search
  int release_order[$];
  int cancel_state[16];
  int first_announced[16];
  int cf_queue[$];
  longint pass_reads[$];
  longint done_cycle;
  bit done_pending;
  int cs2_worst;
  int cancellations;

  typedef struct {
    longint due;
    int sub;
    logic [35:0] word;
  } cx_read_t;

  cx_read_t cx_reads[$];

  // the stage checker of the top, on the bench's clock and the stand-in's selection;
  // it fails the test on its own when T_X or the second search's T_CS is exceeded
  reg          sel_last = 1'b0;
  reg [TW-1:0] sel_tag = '0;
  reg [  31:0] tm_count = 32'd0;
  always @(posedge clk) if (cycles % 4 == 3) tm_count <= tm_count + 32'd1;

  ipr_corr_stage_chk #(
      .TW(TW)
  ) u_stage_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .tm_count        (tm_count),
      .adm_push        (1'b0),
      .adm_tag         ('0),
      .adm_last        (32'd0),
      .adm_dec         (2'd0),
      .adm_fft_log2    (4'd0),
      .adm_ifft_log2   (4'd0),
      .adm_windows     (9'd0),
      .fin_valid       (1'b0),
      .fin_ready       (1'b0),
      .fin_last        (1'b0),
      .fin_tag         ('0),
      .fout_valid      (fout_valid),
      .fout_last       (fout_last),
      .fout_tag        (fout_tag),
      .core_valid      (dut.u_correlator.u_ifft.in_valid),
      .core_ready      (dut.u_correlator.u_ifft.in_ready),
      .core_last       (dut.u_correlator.u_ifft.in_last),
      .core_tag        (dut.u_correlator.u_ifft.in_meta[20:17]),
      // T_CL and the detector stages need the inverse transform and the detector of the top
      .core_last_stream(1'b0),
      .core_pass       (dut.u_correlator.u_ifft.in_meta[21]),
      .cf_valid        (cf_valid),
      .cf_tag          (cf_tag),
      .sel_valid       (sel_last),
      .sel_ready       (1'b1),
      .sel_last        (sel_last),
      .sel_tag         (sel_tag),
      .cx_done_valid   (cx_done_valid),
      .cx_done_tag     (cx_done_tag),
      .seq_k           (dut.u_correlator.u_seq.k_reg),
      .seq_fdm_log2    (dut.u_correlator.u_seq.fdm_log2_reg),
      .seq_smask       (dut.u_correlator.u_seq.smask_reg),
      .seq_words       (dut.u_correlator.u_seq.group_words_reg),
      .seq_lcode       (dut.u_correlator.u_seq.lcode_reg),
      .pf_valid        (pf_valid),
      .pf_ready        (pf_ready),
      .pf_tag          (pf_tag),
      .pf_log2n        (pf_log2n),
      .pf_last         (pf_last),
      .pf_pass         (pf_pass),
      .pf_done         (pf_done),
      .dr_occ_done     (1'b0),
      .dr_occ_tag      ('0)
  );

  typedef struct {
    int half;
    int stream;
    int addr;
    int sub;
    int bin;
  } place_t;

  place_t written[$];
  place_t place;

  always @(posedge clk) begin
    if (!rst_n) begin
      cf_queue.delete();
      pass_reads.delete();
      cx_reads.delete();
      done_pending = 1'b0;
    end else begin
      if (dut.u_correlator.u_read.rd_done && (dut.u_correlator.u_read.rd_occ_last_reg
          || dut.u_correlator.u_read.rd_search_end_reg))
        pass_reads.push_back(cycles);
      if (dut.cor_rd_en) begin
        foreach (cancel_state[t])
          check(cancel_state[t] != 1, $sformatf("correlator reads while tag %0d is cancelled", t));
      end
      if (cf_valid) begin
        check(release_order.size() != 0 && cf_tag == release_order[0], $sformatf(
              "cf for tag %0d out of order", cf_tag));
        check(by_tag[cf_tag].k > 0, $sformatf("cf for tag %0d without cancellation", cf_tag));
        check(cancel_state[cf_tag] == 0, $sformatf("second cf for tag %0d", cf_tag));
        check(pass_reads.size() != 0 && cycles - pass_reads.pop_front() == 7,
              "cf not 7 clocks after the issue of the last first-search read");
        cancel_state[cf_tag] = 1;
        cf_queue.push_back(cf_tag);
      end
      if (dut.rel_valid) begin
        int t;
        check(release_order.size() != 0, "release without an occasion");
        if (release_order.size() != 0) begin
          t = release_order.pop_front();
          check(by_tag[t].k == 0 || cancel_state[t] == 2, $sformatf(
                "tag %0d released before its second search", t));
          check(pass_reads.size() != 0 && cycles - pass_reads.pop_front() == 7,
                "release not 7 clocks after the issue of the last read");
        end
      end
      if (cx_done_valid) begin
        done_cycle   = cycles;
        done_pending = 1'b1;
      end
      if (done_pending && dut.u_correlator.u_ifft.in_valid && dut.u_correlator.u_ifft.in_ready
          && dut.u_correlator.u_ifft.in_first) begin
        check(dut.u_correlator.u_ifft.in_meta[21], "first job after done is not of the second search");
        if (int'(cycles - done_cycle) > cs2_worst) cs2_worst = int'(cycles - done_cycle);
        done_pending = 1'b0;
      end
      if (cx_reads.size() != 0 && cx_reads[0].due == cycles) begin
        cx_read_t r;
        r = cx_reads.pop_front();
        check(cx_rd_data[r.sub*36+:36] == r.word, $sformatf(
              "canceller read sub-bank %0d: %h, expected %h", r.sub, cx_rd_data[r.sub*36+:36],
              r.word));
      end
    end
  end

  // store place of element e of (f, s)
  task automatic element_place(input occasion_t o, input int f, input int e, output int b,
                               output int sub, output int addr, output int half);
    int n, b0, wl, fdm;
    n = 1 << o.log2n;
    fdm = 1 << o.fdm_log2;
    wl = (seq_len(o.lcode) + 3) / 4 + 1;
    b0 = ((o.first_bins[f] % n) + n) % n;
    b = (b0 + e) % n;
    sub = (b + b / (n / 4)) % 4;
    addr = (o.double_half ? f % (fdm / 2) : f) * wl + (b0 % 4 + e) / 4;
    half = o.double_half ? (f >= fdm / 2) : o.half;
  endtask

  // a reset of the bench ends the canceller's work through the epoch, because
  // the coverage build does not disable a running task
  int cancel_epoch = 0;

  task automatic cancel_occasion(input int tag);
    int epoch = cancel_epoch;
    occasion_t o;
    int len, fdm, mt, wl;
    o = by_tag[tag];
    len = seq_len(o.lcode);
    fdm = 1 << o.fdm_log2;
    wl = (len + 3) / 4 + 1;
    mt = tag + 8;

    // the last selection slot follows the detector's first search, so the phase never
    // starts before the last first-search profile has left the inverse transform
    while (first_announced[tag] < corr_ref_nprof(tag)) begin @(negedge clk); if (cancel_epoch != epoch) return; end
    repeat ($urandom_range(3, 20)) begin @(negedge clk); if (cancel_epoch != epoch) return; end
    sel_last = 1'b1;
    sel_tag  = tag;
    begin @(negedge clk); if (cancel_epoch != epoch) return; end
    sel_last = 1'b0;

    // reads through the shared port, compared with the stored spectrum
    for (int k = 0; k < 16; k++) begin
      int f, s, e, b, sub, addr, half;
      cx_read_t r;
      f = $urandom_range(fdm - 1);
      do s = $urandom_range(7); while (!o.smask[s]);
      e = $urandom_range(len - 1);
      element_place(o, f, e, b, sub, addr, half);
      cx_rd_en     = 1'b1;
      cx_rd_half   = half;
      cx_rd_stream = s;
      cx_rd_addr   = addr;
      r.due = cycles + 5;
      r.sub = sub;
      r.word = {18'(corr_ref_fout_q(mt, s, b)), 18'(corr_ref_fout_i(mt, s, b))};
      cx_reads.push_back(r);
      begin @(negedge clk); if (cancel_epoch != epoch) return; end
      cx_rd_en = 1'b0;
      if ($urandom_range(3) == 0) begin @(negedge clk); if (cancel_epoch != epoch) return; end
    end
    repeat (8) begin @(negedge clk); if (cancel_epoch != epoch) return; end

    // whole words of new elements, lanes outside the occasion left alone
    for (int k = 0; k < 24; k++) begin
      int f, s, w;
      f = $urandom_range(fdm - 1);
      do s = $urandom_range(7); while (!o.smask[s]);
      w = $urandom_range(wl - 1);
      cx_wr_en = 4'd0;
      for (int j = 0; j < 4; j++) begin
        int e, b, sub, addr, half, v_i, v_q, amp;
        e = 4 * w + j - ((o.first_bins[f] % (1 << o.log2n)) + (1 << o.log2n)) % 4;
        if (e < 0 || e >= len) continue;
        element_place(o, f, e, b, sub, addr, half);
        amp = (k % 3 == 0) ? 131071 : 4095;
        v_i = $urandom_range(2 * amp) - amp;
        v_q = $urandom_range(2 * amp) - amp;
        cx_wr_en[sub] = 1'b1;
        cx_wr_half = half;
        cx_wr_stream = s;
        cx_wr_addr[sub*10+:10] = addr;
        cx_wr_data[sub*36+:36] = {18'(v_q), 18'(v_i)};
        corr_ref_set_point(mt, s, b, v_i, v_q);
        place.half = half;
        place.stream = s;
        place.addr = addr;
        place.sub = sub;
        place.bin = b;
        written.push_back(place);
      end
      begin @(negedge clk); if (cancel_epoch != epoch) return; end
      cx_wr_en = 4'd0;
    end

    // every written word read back
    repeat (2) begin @(negedge clk); if (cancel_epoch != epoch) return; end
    foreach (written[i]) begin
      cx_read_t r;
      cx_rd_en     = 1'b1;
      cx_rd_half   = written[i].half;
      cx_rd_stream = written[i].stream;
      cx_rd_addr   = written[i].addr;
      r.due = cycles + 5;
      r.sub = written[i].sub;
      r.word = {18'(corr_ref_fout_q(mt, written[i].stream, written[i].bin)),
                18'(corr_ref_fout_i(mt, written[i].stream, written[i].bin))};
      cx_reads.push_back(r);
      begin @(negedge clk); if (cancel_epoch != epoch) return; end
      cx_rd_en = 1'b0;
    end
    written.delete();
    repeat (8) begin @(negedge clk); if (cancel_epoch != epoch) return; end

    // residual shifts, some below the fresh value so that the model must use them; one
    // above it would let the normalisation overflow 18 bits, which the contract excludes
    for (int f = 0; f < fdm; f++) begin
      for (int s = 0; s < 8; s++) begin
        int value;
        if (!o.smask[s]) continue;
        value = corr_ref_fresh_shift(mt, f, s) - $urandom_range(1);
        if (value < 0) value = 0;
        corr_ref_set_shift(mt, f, s, value);
        cx_sh_valid  = 1'b1;
        cx_sh_tag    = tag;
        cx_sh_fo     = f;
        cx_sh_stream = s;
        cx_sh_value  = value;
        begin @(negedge clk); if (cancel_epoch != epoch) return; end
        cx_sh_valid = 1'b0;
        if ($urandom_range(2) == 0) begin @(negedge clk); if (cancel_epoch != epoch) return; end
      end
    end
    void'(corr_ref_recompute(mt));

    repeat ($urandom_range(0, 12)) begin @(negedge clk); if (cancel_epoch != epoch) return; end
    cx_done_valid = 1'b1;
    cx_done_tag   = tag;
    cancel_state[tag] = 2;
    cancellations++;
    begin @(negedge clk); if (cancel_epoch != epoch) return; end
    cx_done_valid = 1'b0;
  endtask

  // the tag is taken into a variable first, because the coverage build
  // refuses a queue method as a task argument
  initial begin
    int tag;
    forever begin
      @(negedge clk);
      if (rst_n && cf_queue.size() != 0) begin
        tag = cf_queue.pop_front();
        cancel_occasion(tag);
      end
    end
  end

  // scenarios
  task automatic setup_scenario(input int which);
    occasions.delete();
    release_order.delete();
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
      // cancellation: K of 1 to 4 beside K = 0, one occasion on both halves
      7: begin
        occasion_k = 2;
        add_occasion(1, 0, 1, 11, 8'b1011_0010, 3, -300, 211);
        occasion_k = 1;
        add_occasion(2, 2, 3, 13, 8'b0000_0101, 2, -3400, 845);
        occasion_k = 0;
        add_occasion(3, 0, 0, 11, 8'b0100_0000, 5, 17, 0);
        occasion_k = 4;
        add_occasion(4, 1, 2, 12, 8'b0001_0000, 1, -1500, 700);
        occasion_k = 3;
        add_occasion(5, 0, 1, 12, 8'b1000_0001, 3, -70, 301);
        occasion_k = 0;
      end
      default: add_occasion(12, 1, 2, 12, 8'b0011_1100, 2, -1200, 600);
    endcase
    foreach (occasions[i]) begin
      for (int j = 0; j < corr_ref_nprof(occasions[i].tag); j++) begin
        profile_t p;
        p.tag  = occasions[i].tag;
        p.j    = j;
        p.pass = 0;
        expected.push_back(p);
      end
      for (int j = 0; occasions[i].k > 0 && j < corr_ref_nprof(occasions[i].tag + 8); j++) begin
        profile_t p;
        p.tag  = occasions[i].tag;
        p.j    = j;
        p.pass = 1;
        expected.push_back(p);
      end
      release_order.push_back(occasions[i].tag);
      first_announced[occasions[i].tag] = 0;
      cancel_state[occasions[i].tag] = 0;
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
        core_jobs[dut.u_correlator.u_ifft.in_meta[20:17]|(dut.u_correlator.u_ifft.in_meta[21]<<3)]++;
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
      "corr_path_sic": begin scenario = 7; seed = 17; end
      "corr_path_sic_reset": begin scenario = 8; seed = 18; end
      "corr_path_core_basic": begin scenario = 0; seed = 31; end
      "corr_path_core_latency": begin scenario = 1; seed = 32; end
      "corr_path_core_sizes": begin scenario = 2; seed = 33; end
      "corr_path_core_sic": begin scenario = 7; seed = 34; end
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
    cs2_worst = 0;
    cancellations = 0;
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
    end else if (scenario == 8) begin
      // reset while the canceller changes the store, then a clean run
      bit waited;
      checking = 1'b0;
      setup_scenario(7);
      fork
        run_occasions();
        begin
          wait (cancel_state[1] == 1);
          repeat (40) @(negedge clk);
        end
      join_any
      disable fork;
      waited = (dut.u_correlator.u_seq.seq_state_reg == 3'd4);
      cancel_epoch++;
      cx_rd_en = 1'b0;
      cx_wr_en = 4'd0;
      cx_sh_valid = 1'b0;
      cx_done_valid = 1'b0;
      reset_dut(3);
      expected.delete();
      cancellations = 0;
      checking = 1'b1;
      check(waited, "the reset missed the cancellation phase");
      setup_scenario(7);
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
      if (occasions[i].k > 0)
        check(core_jobs[occasions[i].tag+8] == corr_ref_njob(occasions[i].tag + 8), $sformatf(
              "tag %0d: %0d second-search jobs, expected %0d",
              occasions[i].tag,
              core_jobs[occasions[i].tag+8],
              corr_ref_njob(
                  occasions[i].tag + 8
              )
              ));
    end
    check(release_order.size() == 0, "a store half not released");
    if (scenario == 7 || scenario == 8) begin
      $display("T_CS of the second search up to %0d clocks after done, limit 112", cs2_worst);
      check(cs2_worst <= 112, $sformatf("T_CS of the second search %0d clocks", cs2_worst));
      check(cancellations == 4, $sformatf("%0d cancellations, expected 4", cancellations));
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
