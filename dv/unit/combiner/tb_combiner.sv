`include "ipr_defs.vh"

module tb_combiner;
  import corr_tb_pkg::*;

  localparam int WATCHDOG = 300000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // transform output
  reg          ix_valid = 1'b0;
  reg [8*18-1:0] ix_data;
  reg [  4*13-1:0] ix_index;
  reg          ix_first;
  reg          ix_last;
  reg [     3:0] ix_log2n;
  reg [     7:0] ix_exp;
  reg [     3:0] ix_tag;
  reg [     2:0] ix_fo;
  reg [     5:0] ix_root;
  reg [     4:0] ix_slot;
  reg          ix_first_stream;
  reg          ix_last_stream;
  reg          ix_pf_last;
  reg          ix_pass;

  wire          acc_rd_en;
  wire [  10:0] acc_rd_addr;
  wire [ 127:0] acc_rd_data;
  wire          acc_wr_en;
  wire [  10:0] acc_wr_addr;
  wire [ 127:0] acc_wr_data;
  wire          fin_wr_en;
  wire [  10:0] fin_wr_addr;
  wire [   3:0] fin_wr_log2n;
  wire [ 127:0] fin_wr_data;
  reg           rsv_valid = 1'b0;
  reg  [  31:0] rsv_mask;
  wire [  31:0] pb_busy;

  wire          pf_valid;
  reg           pf_ready = 1'b0;
  wire [   3:0] pf_tag;
  wire [   2:0] pf_fo;
  wire [   5:0] pf_root;
  wire [  11:0] pf_base;
  wire [   3:0] pf_log2n;
  wire [   7:0] pf_exp;
  wire [  47:0] pf_sum;
  wire          pf_last;
  wire          pf_pass;
  reg           pf_done = 1'b0;
  reg           pb_rd_en = 1'b0;
  reg  [  11:0] pb_rd_addr;
  wire [ 127:0] pb_rd_data;

  ipr_combiner dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ix_valid       (ix_valid),
      .ix_data        (ix_data),
      .ix_index       (ix_index),
      .ix_first       (ix_first),
      .ix_last        (ix_last),
      .ix_log2n       (ix_log2n),
      .ix_exp         (ix_exp),
      .ix_tag         (ix_tag),
      .ix_fo          (ix_fo),
      .ix_root        (ix_root),
      .ix_slot        (ix_slot),
      .ix_first_stream(ix_first_stream),
      .ix_last_stream (ix_last_stream),
      .ix_pf_last     (ix_pf_last),
      .ix_pass        (ix_pass),
      .acc_rd_en      (acc_rd_en),
      .acc_rd_addr    (acc_rd_addr),
      .acc_rd_data    (acc_rd_data),
      .acc_wr_en      (acc_wr_en),
      .acc_wr_addr    (acc_wr_addr),
      .acc_wr_data    (acc_wr_data),
      .fin_wr_en      (fin_wr_en),
      .fin_wr_addr    (fin_wr_addr),
      .fin_wr_log2n   (fin_wr_log2n),
      .fin_wr_data    (fin_wr_data),
      .pf_valid       (pf_valid),
      .pf_ready       (pf_ready),
      .pf_tag         (pf_tag),
      .pf_fo          (pf_fo),
      .pf_root        (pf_root),
      .pf_base        (pf_base),
      .pf_log2n       (pf_log2n),
      .pf_exp         (pf_exp),
      .pf_sum         (pf_sum),
      .pf_last        (pf_last),
      .pf_pass        (pf_pass)
  );

  ipr_prof_buf u_prof_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_rd_en   (acc_rd_en),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_data (acc_rd_data),
      .acc_wr_en   (acc_wr_en),
      .acc_wr_addr (acc_wr_addr),
      .acc_wr_data (acc_wr_data),
      .fin_wr_en   (fin_wr_en),
      .fin_wr_addr (fin_wr_addr),
      .fin_wr_log2n(fin_wr_log2n),
      .fin_wr_data (fin_wr_data),
      .pb_rd_en    (pb_rd_en),
      .pb_rd_addr  (pb_rd_addr),
      .pb_rd_data  (pb_rd_data),
      .rsv_valid   (rsv_valid),
      .rsv_mask    (rsv_mask),
      .pf_done     (pf_done),
      .pb_busy     (pb_busy)
  );

  // expected final profiles in announcement order
  typedef struct {
    int tag;
    int fo;
    int root;
    int slot;
    int log2m;
    int exp;
    longint sum;
    bit last;
    bit pass;
    int unsigned words[];
  } profile_t;

  profile_t expected[$];
  profile_t to_read[$];
  int to_free;
  int profiles_checked;
  int profiles_total;

  // one transform job, driven in bit-reversed quarter columns
  int wi[2048];
  int wq[2048];

  // inputs change on the falling edge with blocking assignments. verilator commits the
  // nonblocking writes of a waiting task once per statement in source order, which keeps
  // only the last lane of a loop and lets the closing ix_valid <= 0 hide the next job.
  task automatic run_job(input int log2m, input int slot, input int first, input int last,
                         input int out_exp, input int tag, input int fo, input int root,
                         input int pf_last_flag, input int level, input bit extreme);
    int m;
    int kq;
    m = 1 << log2m;
    for (int k = 0; k < m; k++) begin
      int amp;
      amp = (1 << (17 - level - (k & 3))) - 1;
      if (extreme) begin
        wi[k] = -131072;
        wq[k] = (k & 1) ? -131072 : 131071;
      end else begin
        wi[k] = $urandom_range(2 * amp) - amp;
        wq[k] = $urandom_range(2 * amp) - amp;
      end
      corr_ref_comb_point(k, wi[k], wq[k]);
    end
    corr_ref_comb_job(slot, first, log2m, out_exp);
    if (last) begin
      profile_t p;
      p.tag = tag;
      p.fo = fo;
      p.root = root;
      p.slot = slot;
      p.log2m = log2m;
      p.exp = corr_ref_comb_exp(slot);
      p.sum = corr_ref_comb_sum(slot, log2m);
      p.last = pf_last_flag;
      p.pass = tag % 2;
      p.words = new[m];
      for (int k = 0; k < m; k++) p.words[k] = corr_ref_comb_word(slot, k);
      if (extreme) begin
        bit saturated = 1'b0;
        foreach (p.words[k]) if (p.words[k] == 32'hFFFF_FFFF) saturated = 1'b1;
        check(saturated, "the extreme group reaches the saturation of the sum");
      end
      expected.push_back(p);

      // claim the final blocks as the correlator does
      rsv_mask = ((64'd1 << (m / 256)) - 1) << (slot * (m / 256));
      while ((pb_busy & rsv_mask) != 0) @(negedge clk);
      rsv_valid = 1'b1;
      @(negedge clk);
      rsv_valid = 1'b0;
    end
    for (int t = 0; t < m / 4; t++) begin
      kq = bitrev(t, log2m - 2);
      if ($urandom_range(99) < 3) begin
        ix_valid = 1'b0;
        @(negedge clk);
      end
      ix_valid        = 1'b1;
      ix_first        = (t == 0);
      ix_last         = (t == m / 4 - 1);
      ix_log2n        = log2m;
      ix_exp          = out_exp;
      ix_tag          = tag;
      ix_fo           = fo;
      ix_root         = root;
      ix_slot         = slot;
      ix_first_stream = first;
      ix_last_stream  = last;
      ix_pf_last      = pf_last_flag;
      ix_pass         = tag % 2;
      for (int q = 0; q < 4; q++) begin
        ix_data[2*q*18+:18]     = wi[q*m/4+kq];
        ix_data[(2*q+1)*18+:18] = wq[q*m/4+kq];
        ix_index[q*13+:13]      = q * m / 4 + kq;
      end
      @(negedge clk);
    end
    ix_valid = 1'b0;
  endtask

  // a group of profiles, stream-major
  task automatic run_group(input int log2m, input int nprof, input int nstream, input int tag,
                           input bit extreme);
    int exps[8];
    int levels[8];
    for (int s = 0; s < nstream; s++) begin
      exps[s] = $urandom_range(16) - 8;
      levels[s] = $urandom_range(10);
    end
    for (int s = 0; s < nstream; s++) begin
      for (int p = 0; p < nprof; p++) begin
        int e;
        e = extreme ? 3 : exps[s] + $urandom_range(2);
        run_job(log2m, p, s == 0, s == nstream - 1, e, tag, (p / 3) % 8, p % 3, (p % 3) == 2,
                levels[s], extreme);
        if ($urandom_range(99) < 10) repeat ($urandom_range(8)) @(negedge clk);
      end
    end
  endtask

  // detector stub
  always @(posedge clk) begin
    if (!rst_n) begin
      pf_ready <= 1'b0;
    end else begin
      if (pf_valid && pf_ready) begin
        if (expected.size() == 0) begin
          check(0, "profile announced beyond the expected ones");
        end else begin
          profile_t e;
          e = expected.pop_front();
          check(pf_tag == e.tag && pf_fo == e.fo && pf_root == e.root && pf_last == e.last,
                $sformatf("profile fields %0d %0d %0d %0d, expected %0d %0d %0d %0d", pf_tag, pf_fo,
                          pf_root, pf_last, e.tag, e.fo, e.root, e.last));
          check(pf_base == e.slot * (1 << e.log2m) / 4,
                $sformatf("profile base %0d for slot %0d", pf_base, e.slot));
          check(pf_log2n == e.log2m, "profile size");
          check(pf_pass == e.pass, "pass bit of the profile");
          check($signed(pf_exp) == e.exp,
                $sformatf("profile exponent %0d, expected %0d", $signed(pf_exp), e.exp));
          check(pf_sum == e.sum, $sformatf("profile sum %0d, expected %0d", pf_sum, e.sum));
          to_read.push_back(e);
        end
      end
      pf_ready <= ($urandom_range(99) < 60);
    end
  end

  profile_t reading;
  bit reading_active;
  int word;
  bit pipe_valid[3];
  int pipe_word[3];
  profile_t pipe_prof[3];
  int release_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_active = 1'b0;
      pb_rd_en <= 1'b0;
      pf_done  <= 1'b0;
      foreach (pipe_valid[i]) pipe_valid[i] = 1'b0;
      to_free = 0;
      release_wait = 0;
    end else begin
      if (pipe_valid[2]) begin
        profile_t p;
        int m;
        p = pipe_prof[2];
        m = 1 << p.log2m;
        for (int q = 0; q < 4; q++) begin
          if (pb_rd_data[32*q+:32] != p.words[q*m/4+pipe_word[2]]) begin
            check(0, $sformatf("slot %0d bin %0d: %0d, expected %0d", p.slot,
                               q * m / 4 + pipe_word[2], pb_rd_data[32*q+:32],
                               p.words[q*m/4+pipe_word[2]]));
          end
        end
        check(1, "profile word");
        if (pipe_word[2] == m / 4 - 1) begin
          profiles_checked++;
          to_free++;
        end
      end
      for (int i = 2; i > 0; i--) begin
        pipe_valid[i] = pipe_valid[i-1];
        pipe_word[i]  = pipe_word[i-1];
        pipe_prof[i]  = pipe_prof[i-1];
      end
      pipe_valid[0] = 1'b0;
      pb_rd_en <= 1'b0;
      if (!reading_active && to_read.size() != 0) begin
        reading = to_read.pop_front();
        reading_active = 1'b1;
        word = 0;
      end
      if (reading_active && $urandom_range(99) < 85) begin
        pb_rd_en   <= 1'b1;
        pb_rd_addr <= reading.slot * (1 << reading.log2m) / 4 + word;
        pipe_valid[0] = 1'b1;
        pipe_word[0]  = word;
        pipe_prof[0]  = reading;
        word++;
        if (word == (1 << reading.log2m) / 4) reading_active = 1'b0;
      end
      pf_done <= 1'b0;
      if (to_free != 0) begin
        if (release_wait == 0) begin
          to_free--;
          pf_done <= 1'b1;
          release_wait = $urandom_range(40);
        end else begin
          release_wait--;
        end
      end
    end
  end

  longint cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d of %0d profiles checked", profiles_checked, profiles_total);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    profiles_checked = 0;
    profiles_total = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // sizes, stream counts and partial groups; the last one saturates
    run_group(8, 32, 3, 1, 1'b0);
    profiles_total += 32;
    run_group(10, 8, 8, 2, 1'b0);
    profiles_total += 8;
    run_group(11, 3, 2, 3, 1'b0);
    profiles_total += 3;
    run_group(8, 5, 1, 4, 1'b0);
    profiles_total += 5;
    run_group(11, 4, 5, 5, 1'b0);
    profiles_total += 4;
    run_group(10, 2, 8, 6, 1'b1);
    profiles_total += 2;

    wait (profiles_checked == profiles_total && to_free == 0);
    repeat (50) @(posedge clk);
    $display("%0d checks, %0d errors, %0d profiles", checks, errors, profiles_checked);
    if (errors == 0 && checks > 0 && expected.size() == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
