`include "ipr_defs.vh"

module tb_det_rtl #(
    parameter bit RATE = 1'b0,
    parameter bit BACK = 1'b0,
    parameter bit WORST = 1'b0,
    parameter bit SWEEP = 1'b0,
    parameter bit TIMING = 1'b0,
    parameter bit MARGINS = 1'b0,
    parameter bit SIC = 1'b0,
    parameter bit EDGE = 1'b0,
    parameter bit GAP = 1'b0,
    parameter bit NEAR_FAR = 1'b0,
    parameter bit GAP_EDGES = 1'b0,
    parameter bit NEAR_SHIFT = 1'b0,
    parameter int PT_LAT = 1
);

  import "DPI-C" function int tb_scenario_count();
  import "DPI-C" function int tb_rate_first();
  import "DPI-C" function int tb_grid();
  import "DPI-C" function int tb_last_root();
  import "DPI-C" function int tb_timing_first();
  import "DPI-C" function int tb_timing_count();
  import "DPI-C" function int tb_timing_kinds();
  import "DPI-C" function int tb_margin_first();
  import "DPI-C" function int tb_margin_count();
  import "DPI-C" function string tb_scenario_name(input int s);
  import "DPI-C" function void tb_build(input int s, input int seed);
  import "DPI-C" function int tb_lcode();
  import "DPI-C" function int tb_log2m();
  import "DPI-C" function int tb_fft_log2();
  import "DPI-C" function int tb_dec_code();
  import "DPI-C" function int tb_alpha();
  import "DPI-C" function int tb_beta();
  import "DPI-C" function int tb_nfo();
  import "DPI-C" function int tb_nroot();
  import "DPI-C" function int tb_npre();
  import "DPI-C" function longint tb_pre_entry(input int p);
  import "DPI-C" function int tb_bin(input int fo, input int root, input int b);
  import "DPI-C" function longint tb_sum(input int fo, input int root);
  import "DPI-C" function int tb_exp(input int fo, input int root);
  import "DPI-C" function int tb_want_detect(input int fo, input int p);
  import "DPI-C" function int tb_want_delay(input int fo, input int p);
  import "DPI-C" function int tb_want_power(input int fo, input int p);
  import "DPI-C" function int tb_want_noise(input int fo);
  import "DPI-C" function int tb_want_exp(input int fo);
  import "DPI-C" function int tb_sic_first();
  import "DPI-C" function int tb_sic_count();
  import "DPI-C" function int tb_sic_timing_first();
  import "DPI-C" function int tb_sic_timing_count();
  import "DPI-C" function void tb_set_pass(input int pass);
  import "DPI-C" function void tb_set_plain(input int plain);
  import "DPI-C" function int tb_k();
  import "DPI-C" function int tb_gamma();
  import "DPI-C" function int tb_intent();
  import "DPI-C" function int tb_want_cancel(input int fo, input int p);
  import "DPI-C" function int tb_want_noise1(input int fo);
  import "DPI-C" function int tb_want_exp1(input int fo);
  import "DPI-C" function int tb_want_sel_hit(input int fo, input int j);
  import "DPI-C" function int tb_want_sel_root(input int fo, input int j);
  import "DPI-C" function int tb_want_sel_pos(input int fo, input int j);
  import "DPI-C" function int tb_edge_first();
  import "DPI-C" function int tb_edge_count();
  import "DPI-C" function int tb_truth_pre(input int fo);
  import "DPI-C" function int tb_truth_delay(input int fo);
  import "DPI-C" function int tb_gap_first();
  import "DPI-C" function int tb_gap_count();
  import "DPI-C" function int tb_near_far_first();
  import "DPI-C" function int tb_near_far_count();
  import "DPI-C" function int tb_truth(input int fo, input int p);
  import "DPI-C" function int tb_gap_edges_first();
  import "DPI-C" function int tb_gap_edges_count();
  import "DPI-C" function int tb_near_shift_first();
  import "DPI-C" function int tb_near_shift_count();
  import "DPI-C" function int tb_truth_tolerance(input int fo, input int p);

  // the gap sweep runs 377 occasions, about 610,000 cycles, and the near-shift test 619
  // occasions, about 980,000 cycles
  localparam int WATCHDOG = NEAR_SHIFT ? 2000000 : GAP ? 1000000 : 400000;
  localparam int SLOTS = 8;
  // profiles before the steady state
  localparam int SETTLE = 2;
  // detector latency from the end of the last pass to the occasion's done is
  // 128 + 3 W_L, W_L being the windows of the last root, and the longest the
  // correlator may wait for pf_ready beyond its own M/4 + 4 grid
  localparam int T_DL_BASE = 104;
  localparam int T_DL_PER_WINDOW = 3;
  localparam int STALL_LIMIT = 4;
  // selection and merge
  localparam int T_SEL = 48;
  localparam int T_MG = 16;

  function automatic int t_dl();
    int windows = 0;
    for (int p = 0; p < tb_npre(); p++) begin
      longint entry = tb_pre_entry(p);
      if (int'(entry[5:0]) == tb_nroot() - 1) windows += 1 + int'(entry[33:32]);
    end
    return T_DL_BASE + T_DL_PER_WINDOW * windows;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                          pf_valid = 1'b0;
  logic                          pf_ready;
  logic [`IPR_TAG_W-1:0]         pf_tag = '0;
  logic [2:0]                    pf_fo = '0;
  logic [5:0]                    pf_root = '0;
  logic [11:0]                   pf_base = '0;
  logic [3:0]                    pf_log2n = '0;
  logic [`IPR_EXP_W-1:0]         pf_exp = '0;
  logic [47:0]                   pf_sum = '0;
  logic                          pf_last = 1'b0;
  logic                          pf_pass = 1'b0;
  logic                          pf_done;
  logic                          pb_rd_en;
  logic [11:0]                   pb_rd_addr;
  logic [4*`IPR_PROF_W-1:0]      pb_rd_data;
  logic [`IPR_TAG_W-1:0]         ctx_rd_tag;
  logic [`IPR_CX_W-1:0]          ctx_rd_hdr;
  logic [`IPR_AX_W-1:0]          ctx_rd_ax;
  logic                          pt_rd_en;
  logic [9:0]                    pt_rd_addr;
  logic [`IPR_PT_W-1:0]          pt_rd_data;
  logic                          sel_valid;
  logic                          sel_ready = 1'b1;
  logic [`IPR_TAG_W-1:0]         sel_tag;
  logic [2:0]                    sel_fo;
  logic [1:0]                    sel_slot;
  logic                          sel_hit;
  logic [5:0]                    sel_root;
  logic [`IPR_POS256_W-1:0]      sel_pos;
  logic                          sel_last;
  logic                          dr_valid;
  logic                          dr_cancel;
  logic [`IPR_POWER_W-1:0]       dr_noise1;
  logic [`IPR_EXP_W-1:0]         dr_exp1;
  logic [`IPR_TAG_W-1:0]         dr_tag;
  logic [2:0]                    dr_fo;
  logic [5:0]                    dr_pre;
  logic                          dr_detect;
  logic [`IPR_DELAY_W-1:0]       dr_delay;
  logic [`IPR_POWER_W-1:0]       dr_power;
  logic                          dr_fo_valid;
  logic [`IPR_TAG_W-1:0]         dr_fo_tag;
  logic [2:0]                    dr_fo_index;
  logic [`IPR_POWER_W-1:0]       dr_noise;
  logic [`IPR_EXP_W-1:0]         dr_exp;
  logic                          dr_occ_done;
  logic [`IPR_TAG_W-1:0]         dr_occ_tag;

  ipr_detector #(
      .PT_LAT(PT_LAT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pf_valid   (pf_valid),
      .pf_ready   (pf_ready),
      .pf_tag     (pf_tag),
      .pf_fo      (pf_fo),
      .pf_root    (pf_root),
      .pf_base    (pf_base),
      .pf_log2n   (pf_log2n),
      .pf_exp     (pf_exp),
      .pf_sum     (pf_sum),
      .pf_last    (pf_last),
      .pf_pass    (pf_pass),
      .pf_done    (pf_done),
      .pb_rd_en   (pb_rd_en),
      .pb_rd_addr (pb_rd_addr),
      .pb_rd_data (pb_rd_data),
      .ctx_rd_tag (ctx_rd_tag),
      .ctx_rd_hdr (ctx_rd_hdr),
      .ctx_rd_ax  (ctx_rd_ax),
      .pt_rd_en   (pt_rd_en),
      .pt_rd_addr (pt_rd_addr),
      .pt_rd_data (pt_rd_data),
      .sel_valid  (sel_valid),
      .sel_ready  (sel_ready),
      .sel_tag    (sel_tag),
      .sel_fo     (sel_fo),
      .sel_slot   (sel_slot),
      .sel_hit    (sel_hit),
      .sel_root   (sel_root),
      .sel_pos    (sel_pos),
      .sel_last   (sel_last),
      .dr_valid   (dr_valid),
      .dr_tag     (dr_tag),
      .dr_fo      (dr_fo),
      .dr_pre     (dr_pre),
      .dr_detect  (dr_detect),
      .dr_cancel  (dr_cancel),
      .dr_delay   (dr_delay),
      .dr_power   (dr_power),
      .dr_fo_valid(dr_fo_valid),
      .dr_fo_tag  (dr_fo_tag),
      .dr_fo_index(dr_fo_index),
      .dr_noise   (dr_noise),
      .dr_exp     (dr_exp),
      .dr_noise1  (dr_noise1),
      .dr_exp1    (dr_exp1),
      .dr_occ_done(dr_occ_done),
      .dr_occ_tag (dr_occ_tag)
  );

  // behavioural profile buffer, two-cycle read
  logic [4*`IPR_PROF_W-1:0] pbuf[4096];
  logic [4*`IPR_PROF_W-1:0] pb_stage;
  always @(posedge clk) begin
    if (pb_rd_en) pb_stage <= pbuf[pb_rd_addr];
    pb_rd_data <= pb_stage;
  end

  // context stub with a one-cycle read, preamble table stub with a read of PT_LAT cycles
  logic [`IPR_CX_W-1:0] ctx_hdr[16];
  logic [`IPR_AX_W-1:0] ctx_ax[16];
  logic [`IPR_PT_W-1:0] pre_table[1024];
  logic [`IPR_PT_W-1:0] pt_line[PT_LAT];
  always @(posedge clk) begin
    ctx_rd_hdr <= ctx_hdr[ctx_rd_tag];
    ctx_rd_ax  <= ctx_ax[ctx_rd_tag];
    if (pt_rd_en) pt_line[0] <= pre_table[pt_rd_addr];
    for (int k = 1; k < PT_LAT; k++) pt_line[k] <= pt_line[k-1];
  end
  assign pt_rd_data = pt_line[PT_LAT-1];

  int errors = 0;
  int compared = 0;
  int rated = 0;
  int pass_end = 0;
  int latency = 0;
  int occ_latency = 0;
  int passes = 0;
  int occ_profiles[$];
  int occ_pass_end[$];
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog");
      $display("TEST FAILED");
      $finish;
    end
  end

  // result monitor against the reference model
  bit expecting = 1'b0;
  int tag_queue[$];
  int mon_fo;
  int mon_pre;
  int occ_count = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_fo  <= 0;
      mon_pre <= 0;
      passes = 0;
    end else begin
      if (dr_valid) begin
        if (!expecting || mon_fo >= tb_nfo() || mon_pre >= tb_npre()) begin
          fail($sformatf("unexpected result for preamble %0d", dr_pre));
        end else begin
          compared++;
          if (dr_tag != tag_queue[0] || dr_fo != mon_fo || dr_pre != mon_pre ||
              dr_detect != tb_want_detect(mon_fo, mon_pre) ||
              dr_delay != tb_want_delay(mon_fo, mon_pre) ||
              dr_power != tb_want_power(mon_fo, mon_pre) ||
              dr_cancel != tb_want_cancel(mon_fo, mon_pre))
            fail($sformatf("fo %0d pre %0d: got tag %0d fo %0d pre %0d det %0d cancel %0d delay %0d power %0d, want det %0d cancel %0d delay %0d power %0d",
                           mon_fo, mon_pre, dr_tag, dr_fo, dr_pre, dr_detect, dr_cancel, dr_delay,
                           dr_power, tb_want_detect(mon_fo, mon_pre), tb_want_cancel(mon_fo, mon_pre),
                           tb_want_delay(mon_fo, mon_pre), tb_want_power(mon_fo, mon_pre)));
          mon_pre <= mon_pre + 1;
        end
      end
      if (pf_done) begin
        pass_end <= cycles;
        passes = passes + 1;
        if (occ_profiles.size() > 0 && passes == occ_profiles[0]) begin
          occ_pass_end.push_back(cycles);
          void'(occ_profiles.pop_front());
        end
      end
      if (dr_fo_valid) begin
        if (cycles - pass_end > latency) latency <= cycles - pass_end;
        if (!expecting || mon_fo >= tb_nfo() || mon_pre != tb_npre()) begin
          fail($sformatf("frequency occasion line after %0d preambles", mon_pre));
        end else begin
          compared++;
          if (dr_fo_tag != tag_queue[0] || dr_fo_index != mon_fo || dr_noise != tb_want_noise(mon_fo) ||
              $signed(dr_exp) != tb_want_exp(mon_fo) || dr_noise1 != tb_want_noise1(mon_fo) ||
              $signed(dr_exp1) != tb_want_exp1(mon_fo))
            fail($sformatf("fo %0d: got noise %0d exp %0d noise1 %0d exp1 %0d, want noise %0d exp %0d noise1 %0d exp1 %0d",
                           mon_fo, dr_noise, $signed(dr_exp), dr_noise1, $signed(dr_exp1),
                           tb_want_noise(mon_fo), tb_want_exp(mon_fo), tb_want_noise1(mon_fo),
                           tb_want_exp1(mon_fo)));
        end
        mon_fo  <= mon_fo + 1;
        mon_pre <= 0;
      end
      if (dr_occ_done) begin
        if (!expecting || mon_fo != tb_nfo() || tag_queue.size() == 0 || dr_occ_tag != tag_queue[0])
          fail($sformatf("occasion done for tag %0d after %0d frequency occasions", dr_occ_tag,
                         mon_fo));
        if (tag_queue.size() > 0) void'(tag_queue.pop_front());
        if (occ_pass_end.size() > 0) begin
          if (cycles - occ_pass_end[0] > occ_latency) occ_latency = cycles - occ_pass_end[0];
          void'(occ_pass_end.pop_front());
        end
        occ_count <= occ_count + 1;
        mon_fo    <= 0;
        mon_pre   <= 0;
      end
    end
  end

  // edge and gap edge cases: one detection a frequency occasion, at the preamble and delay
  // the profile was built for, within two samples, where the case gives them
  int edge_detections = 0;
  always @(posedge clk) begin
    if ((EDGE || GAP_EDGES) && rst_n && expecting) begin
      if (dr_valid && dr_detect) begin
        edge_detections++;
        if (tb_truth_pre(dr_fo) >= 0 && (int'(dr_pre) != tb_truth_pre(dr_fo) ||
            int'(dr_delay) > tb_truth_delay(dr_fo) + 32 || int'(dr_delay) + 32 < tb_truth_delay(dr_fo)))
          fail($sformatf("fo %0d: detection at preamble %0d delay %0d/16, sent to preamble %0d at %0d/16",
                         dr_fo, dr_pre, dr_delay, tb_truth_pre(dr_fo), tb_truth_delay(dr_fo)));
      end
      if (dr_fo_valid) begin
        if (tb_truth_pre(dr_fo_index) >= 0 && edge_detections != 1)
          fail($sformatf("fo %0d: %0d detections of one clean preamble", dr_fo_index,
                         edge_detections));
        edge_detections = 0;
      end
    end
  end

  // gap and near-shift cases: every preamble sent is detected within its tolerance of its delay,
  // and no other
  localparam int TRUTH_ABSENT = -1;
  localparam int TRUTH_UNSCORED = -2;
  localparam int TRUTH_FREE = -3;

  function automatic bit truth_met(int want, int tolerance, bit detect, int delay);
    if (want == TRUTH_FREE) return 1'b1;
    if (want == TRUTH_ABSENT) return !detect;
    if (want == TRUTH_UNSCORED) return detect;
    return detect && delay <= want + tolerance && delay + tolerance >= want;
  endfunction

  function automatic string truth_text(int want, int tolerance);
    if (want == TRUTH_ABSENT) return "not sent";
    if (want == TRUTH_UNSCORED) return "sent less than 6 dB above the threshold";
    return $sformatf("sent at %0d/16, within %0d/16", want, tolerance);
  endfunction

  int gap_scenario = 0;
  always @(posedge clk) begin
    if (GAP && rst_n && expecting && dr_valid) begin
      automatic int want = tb_truth(int'(dr_fo), int'(dr_pre));
      automatic int tolerance = tb_truth_tolerance(int'(dr_fo), int'(dr_pre));
      if (!truth_met(want, tolerance, dr_detect, int'(dr_delay)))
        fail($sformatf("%s, fo %0d pre %0d: detector gives det %0d delay %0d/16, %s",
                       tb_scenario_name(gap_scenario), dr_fo, dr_pre, dr_detect, dr_delay,
                       truth_text(want, tolerance)));
    end
  end

  task automatic check_reference_truth(int s);
    for (int f = 0; f < tb_nfo(); f++)
      for (int p = 0; p < tb_npre(); p++)
        if (!truth_met(tb_truth(f, p), tb_truth_tolerance(f, p), tb_want_detect(f, p) != 0,
                       tb_want_delay(f, p)))
          fail($sformatf("%s, fo %0d pre %0d: reference gives det %0d delay %0d/16, %s",
                         tb_scenario_name(s), f, p, tb_want_detect(f, p), tb_want_delay(f, p),
                         truth_text(tb_truth(f, p), tb_truth_tolerance(f, p))));
  endtask

  // profile driver
  bit search_pass = 1'b0;
  int slot = 0;
  int offers[$];
  int ends[$];
  int accepts[$];
  int accept_count = 0;
  int presented = 0;
  int pass_target = 0;
  int widest_stall = 0;
  // profiles of more than M/4 windows hold the correlator, which the timing test allows
  bit check_stall = 1'b1;

  // accepted profiles, with the cycle of the accepting edge
  always @(posedge clk) begin
    if (pf_valid && pf_ready) begin
      accepts.push_back(cycles);
      accept_count <= accept_count + 1;
    end
  end

  // The tasks below run on the falling edge. They drive the inputs with
  // blocking assignments and read only values that settled at the rising edge
  // before. Code resumed by a rising edge sees that edge's register updates in
  // one simulator and not in the other, and one of them keeps the first of two
  // nonblocking writes to a signal in the same time step.

  // a profile buffer slot is written again only after the detector's pf_done for it
  task automatic present(int tag, int f, int r);
    int size = 1 << tb_log2m();
    int quarter = size / 4;
    int base = slot * 512;
    int accepted_before;
    while (passes + SLOTS <= presented) @(negedge clk);
    slot = (slot + 1) % SLOTS;
    for (int w = 0; w < quarter; w++)
      pbuf[base+w] = {tb_bin(f, r, w + 3 * quarter), tb_bin(f, r, w + 2 * quarter),
                      tb_bin(f, r, w + quarter), tb_bin(f, r, w)};
    presented++;
    offers.push_back(cycles);
    pf_valid = 1'b1;
    pf_tag   = tag;
    pf_fo    = f;
    pf_root  = r;
    pf_base  = base;
    pf_log2n = tb_log2m();
    pf_exp   = tb_exp(f, r);
    pf_sum   = tb_sum(f, r);
    pf_last  = (f == tb_nfo() - 1) && (r == tb_nroot() - 1);
    pf_pass  = search_pass;
    accepted_before = accept_count;
    do @(negedge clk); while (accept_count == accepted_before);
    pf_valid = 1'b0;
  endtask

  function automatic void expect_occasion(int tag);
    tag_queue.push_back(tag);
    pass_target += tb_nfo() * tb_nroot();
    occ_profiles.push_back(pass_target);
  endfunction

  // occasions one after the other with the correlator's grid of M/4 + 4 cycles a
  // profile: the correlator hands over profile j at t0 + j (M/4 + 4) unless the
  // detector held an earlier one, and it may wait at most STALL_LIMIT cycles.
  // due is the cycle count at the first edge that can accept the profile.
  task automatic drive_grid(int tags[$]);
    int job = (1 << tb_log2m()) / 4 + 4;
    int due = cycles + 1;
    foreach (tags[k]) begin
      expect_occasion(tags[k]);
      for (int f = 0; f < tb_nfo(); f++) begin
        for (int r = 0; r < tb_nroot(); r++) begin
          int stall;
          while (cycles < due) @(negedge clk);
          present(tags[k], f, r);
          stall = accepts[accepts.size()-1] - due;
          if (stall > widest_stall) widest_stall = stall;
          if (check_stall && stall > STALL_LIMIT)
            fail($sformatf("tag %0d fo %0d root %0d: correlator held %0d cycles by pf_ready", tags[k],
                           f, r, stall));
          due = (stall > 0 ? accepts[accepts.size()-1] : due) + job;
        end
      end
    end
  endtask

  task automatic load_context(int tag);
    logic [`IPR_CX_W-1:0] hdr;
    hdr = '0;
    hdr[`IPR_CX_LCODE] = tb_lcode();
    hdr[`IPR_CX_DEC] = tb_dec_code();
    hdr[`IPR_CX_FFT_LOG2] = tb_fft_log2();
    hdr[`IPR_CX_NPRE] = tb_npre();
    hdr[`IPR_CX_NROOT] = tb_nroot();
    hdr[`IPR_CX_K] = tb_k();
    ctx_hdr[tag] = hdr;
    ctx_ax[tag] = {tb_gamma()[23:0], tb_beta()[15:0], tb_alpha()[15:0]};
    for (int p = 0; p < 64; p++)
      pre_table[{tag[3:0], p[5:0]}] = (p < tb_npre()) ? tb_pre_entry(p) : '1;
  endtask

  task automatic drive(int tag);
    for (int f = 0; f < tb_nfo(); f++)
      for (int r = 0; r < tb_nroot(); r++) present(tag, f, r);
  endtask

  // reset reset_delay cycles after the first profile read, for reset_width cycles
  int reset_delay = 20;
  int reset_width = 3;

  task automatic run(int s, int tag, bit with_reset);
    int occ_start;
    tb_build(s, 1);
    load_context(tag);
    expecting = 1'b1;
    accepts.delete();
    if (with_reset) begin
      fork
        drive(tag);
        begin
          @(negedge clk iff pb_rd_en);
          repeat (reset_delay + 1) @(negedge clk);
        end
      join_any
      disable fork;
      pf_valid = 1'b0;
      rst_n    = 1'b0;
      repeat (reset_width) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      accepts.delete();
      tag_queue.delete();
      occ_profiles.delete();
      occ_pass_end.delete();
      pass_target = 0;
      presented   = 0;
    end
    occ_start = occ_count;
    expect_occasion(tag);
    drive(tag);
    @(negedge clk iff occ_count != occ_start);
    repeat (2) @(negedge clk);
    expecting = 1'b0;
    if (accepts.size() > 1) begin
      int size = 1 << tb_log2m();
      real mean = real'(accepts[accepts.size()-1] - accepts[0]) / (accepts.size() - 1);
      $display("rate %s, L=%0d: %0.1f cycles per profile (M/4 + 4 = %0d)", tb_scenario_name(s),
               tb_lcode() == 0 ? 139 : tb_lcode() == 1 ? 571 : tb_lcode() == 2 ? 839 : 1151, mean,
               size / 4 + 4);
    end
    if (RATE) check_rate();
    $display("latency from the end of the last pass to the occasion line: up to %0d cycles",
             latency);
    $display("latency from the end of the last pass to the occasion's done: up to %0d cycles",
             occ_latency);
    if (WORST && occ_latency > t_dl())
      fail($sformatf("occasion done %0d cycles after its last pass, above T_DL = %0d", occ_latency,
                     t_dl()));
    latency = 0;
    occ_latency = 0;
  endtask

  // four occasions with different tags, FDM 8 and 4 roots, without a gap between them
  task automatic run_grid();
    int tags[$] = '{3, 8, 12, 1};
    int occ_start = occ_count;
    tb_build(tb_grid(), 1);
    foreach (tags[k]) load_context(tags[k]);
    expecting = 1'b1;
    accepts.delete();
    drive_grid(tags);
    @(negedge clk iff occ_count == occ_start + tags.size());
    repeat (2) @(negedge clk);
    expecting = 1'b0;
    $display("%s: %0d occasions, correlator held at most %0d cycles, occasion done up to %0d cycles after the last pass",
             tb_scenario_name(tb_grid()), tags.size(), widest_stall, occ_latency);
    if (tag_queue.size() != 0) fail($sformatf("%0d occasions never finished", tag_queue.size()));
  endtask

  // cycles of every accept and every result strobe, counted from the start of a run
  typedef enum int {
    EV_ACCEPT,
    EV_RESULT,
    EV_LINE,
    EV_DONE,
    EV_SLOT
  } event_kind_t;
  typedef struct {
    event_kind_t kind;
    int cycle;
  } event_t;
  bit recording = 1'b0;
  int origin = 0;
  event_t events[$];
  int detections = 0;

  always @(posedge clk) begin
    if (recording && rst_n) begin
      if (pf_valid && pf_ready) events.push_back('{EV_ACCEPT, cycles - origin});
      if (dr_valid) events.push_back('{EV_RESULT, cycles - origin});
      if (dr_valid && dr_detect) detections++;
      if (dr_fo_valid) events.push_back('{EV_LINE, cycles - origin});
      if (dr_occ_done) events.push_back('{EV_DONE, cycles - origin});
    end
  end

  // one occasion on the correlator's grid, from reset
  task automatic run_timing(int s, int tag);
    int occ_start;
    tb_build(s, 1);
    load_context(tag);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    accepts.delete();
    tag_queue.delete();
    occ_profiles.delete();
    occ_pass_end.delete();
    events.delete();
    detections = 0;
    widest_stall = 0;
    pass_target = 0;
    presented = 0;
    slot = 0;
    occ_start = occ_count;
    origin = cycles;
    recording = 1'b1;
    expecting = 1'b1;
    drive_grid('{tag});
    @(negedge clk iff occ_count != occ_start);
    repeat (2) @(negedge clk);
    expecting = 1'b0;
    recording = 1'b0;
  endtask

  // cycle of every pass end since the last reset
  always @(posedge clk) if (rst_n && pf_done) ends.push_back(cycles);

  function automatic int widest_root();
    int widest = 0;
    for (int r = 0; r < tb_nroot(); r++) begin
      int windows = 0;
      for (int p = 0; p < tb_npre(); p++) begin
        longint entry = tb_pre_entry(p);
        if (int'(entry[5:0]) == r) windows += 1 + int'(entry[33:32]);
      end
      if (windows > widest) widest = windows;
    end
    return widest;
  endfunction

  // Four occasions of the current table from reset, in one of three patterns: every profile
  // offered in the cycle after the previous one is taken, offers on a grid of M/4 cycles, and
  // offers a swept delay after the previous acceptance.
  task automatic run_margins(int tag, int pattern, int span);
    int quarter = (1 << tb_log2m()) / 4;
    int profile = 0;
    int due;
    int occ_start;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int k = 0; k < 4; k++) load_context(tag + k);
    accepts.delete();
    tag_queue.delete();
    occ_profiles.delete();
    occ_pass_end.delete();
    offers.delete();
    ends.delete();
    pass_target = 0;
    presented = 0;
    slot = 0;
    occ_start = occ_count;
    expecting = 1'b1;
    due = cycles + 1;
    for (int k = 0; k < 4; k++) begin
      expect_occasion(tag + k);
      for (int f = 0; f < tb_nfo(); f++) begin
        for (int r = 0; r < tb_nroot(); r++) begin
          if (pattern == 1) begin
            while (cycles < due) @(negedge clk);
            due += quarter;
          end else if (pattern == 2) begin
            repeat ((profile * 29) % span) @(negedge clk);
          end
          present(tag + k, f, r);
          profile++;
        end
      end
    end
    @(negedge clk iff occ_count == occ_start + 4);
    repeat (2) @(negedge clk);
    expecting = 1'b0;
    if (tag_queue.size() != 0) fail($sformatf("%0d occasions never finished", tag_queue.size()));
  endtask

  // Every pass must end within C_D of the previous pass end or within T_DS of its profile's
  // offer, whichever is later, with the excesses X and Y of the table's root with the most
  // windows. A pass is counted under the rule that gives its limit.
  task automatic check_margins();
    $display("margins: %-34s %4s %5s %3s %3s | %8s %5s %4s %6s %4s %4s | %5s %4s %6s %4s %4s",
             "table", "M", "W_max", "X", "Y", "interval", "mean", "C_D", "margin", "n", "over",
             "start", "T_DS", "margin", "n", "over");
    for (int c = 0; c < tb_margin_count(); c++) begin
      int s = tb_margin_first() + c;
      int quarter;
      int widest;
      int excess_pass;
      int excess_start;
      int pass_limit;
      int start_limit;
      int worst_interval = 0;
      int worst_start = 0;
      int intervals = 0;
      int starts = 0;
      int interval_sum = 0;
      int interval_over = 0;
      int start_over = 0;
      string first_interval_over = "";
      string first_start_over = "";
      tb_build(s, 1);
      quarter = (1 << tb_log2m()) / 4;
      widest = widest_root();
      excess_pass = widest + 12 > quarter ? widest + 12 - quarter : 0;
      excess_start = widest + 24 > quarter ? widest + 24 - quarter : 0;
      pass_limit = quarter + 4 + excess_pass;
      start_limit = 2 * quarter + 32 + excess_start;
      for (int pattern = 0; pattern < 3; pattern++) begin
        run_margins(4 * pattern, pattern, pass_limit + start_limit);
        if (ends.size() != offers.size())
          fail($sformatf("%s, pattern %0d: %0d pass ends for %0d offers", tb_scenario_name(s),
                         pattern, ends.size(), offers.size()));
        for (int k = 0; k < ends.size() && k < offers.size(); k++) begin
          int interval = k > 0 ? ends[k] - ends[k-1] : 0;
          int start = ends[k] - offers[k];
          if (k > 0 && ends[k-1] + pass_limit >= offers[k] + start_limit) begin
            intervals++;
            interval_sum += interval;
            if (interval > worst_interval) worst_interval = interval;
            if (interval > pass_limit) begin
              if (interval_over == 0)
                first_interval_over = $sformatf("pattern %0d, pass %0d, %0d cycles", pattern, k,
                                                interval);
              interval_over++;
            end
          end else begin
            starts++;
            if (start > worst_start) worst_start = start;
            if (start > start_limit) begin
              if (start_over == 0)
                first_start_over = $sformatf("pattern %0d, pass %0d, %0d cycles", pattern, k,
                                             start);
              start_over++;
            end
          end
        end
      end
      $display("margins: %-34s %4d %5d %3d %3d | %8d %5.1f %4d %6d %4d %4d | %5d %4d %6d %4d %4d",
               tb_scenario_name(s), 4 * quarter, widest, excess_pass, excess_start,
               worst_interval, intervals > 0 ? real'(interval_sum) / intervals : 0.0, pass_limit,
               pass_limit - worst_interval, intervals, interval_over, worst_start, start_limit,
               start_limit - worst_start, starts, start_over);
      if (interval_over > 0)
        fail($sformatf("%s: %0d passes end more than C_D = %0d cycles after the previous one, first %s",
                       tb_scenario_name(s), interval_over, pass_limit, first_interval_over));
      if (start_over > 0)
        fail($sformatf("%s: %0d passes end more than T_DS = %0d cycles after their offer, first %s",
                       tb_scenario_name(s), start_over, start_limit, first_start_over));
      if (intervals == 0 || starts < 8)
        fail($sformatf("%s: %0d passes under C_D and %0d under T_DS", tb_scenario_name(s),
                       intervals, starts));
    end
  endtask

  // every kind of data must give the accepts and the result strobes of the first, cycle for cycle
  task automatic check_timing();
    event_t reference[$];
    int done_cycle;
    real interval;
    for (int d = 0; d < tb_timing_count(); d++) begin
      for (int k = 0; k < tb_timing_kinds(); k++) begin
        int s = tb_timing_first() + d * tb_timing_kinds() + k;
        run_timing(s, d + 4);
        done_cycle = events.size() > 0 ? events[events.size()-1].cycle : -1;
        interval = accepts.size() > SETTLE + 1 ?
            real'(accepts[accepts.size()-1] - accepts[SETTLE]) / (accepts.size() - 1 - SETTLE) : 0.0;
        $display("%s: %0d detections, %0d events, %0.1f cycles a profile after the first two, correlator held up to %0d cycles, occasion done at cycle %0d, %0d cycles after the last pass (T_DL = %0d)",
                 tb_scenario_name(s), detections, events.size(), interval, widest_stall,
                 done_cycle, occ_latency, t_dl());
        if (occ_latency > t_dl())
          fail($sformatf("%s: occasion done %0d cycles after its last pass, above T_DL = %0d",
                         tb_scenario_name(s), occ_latency, t_dl()));
        occ_latency = 0;
        if (k == 0) begin
          reference = events;
          continue;
        end
        if (events.size() != reference.size())
          fail($sformatf("%s: %0d events, %0d with the first kind of data", tb_scenario_name(s),
                         events.size(), reference.size()));
        for (int e = 0; e < events.size() && e < reference.size(); e++) begin
          if (events[e] != reference[e]) begin
            fail($sformatf("%s: event %0d is %s at cycle %0d, %s at cycle %0d with the first kind of data",
                           tb_scenario_name(s), e, events[e].kind.name(), events[e].cycle,
                           reference[e].kind.name(), reference[e].cycle));
            break;
          end
        end
      end
    end
  endtask

  // selection slots against the model, in the order (frequency occasion, slot)
  bit sel_expecting = 1'b0;
  bit sel_stall = 1'b0;
  int sel_count = 0;
  int sel_done = 0;
  int sel_last_cycle = 0;
  int first_done_cycle = 0;
  int sel_worst = 0;
  int sel_state = 1;

  always @(posedge clk) begin
    if (rst_n && sel_valid && sel_ready) begin
      // automatic, so that the initializers run at every slot and not once at time zero
      automatic int f = sel_count / (tb_k() > 0 ? tb_k() : 1);
      automatic int j = sel_count % (tb_k() > 0 ? tb_k() : 1);
      automatic bit last = (sel_count == tb_nfo() * tb_k() - 1);
      if (!sel_expecting || tb_k() == 0 || f >= tb_nfo()) begin
        fail($sformatf("unexpected selection slot, fo %0d slot %0d", sel_fo, sel_slot));
      end else begin
        compared++;
        if (sel_tag != tag_queue[0] || sel_fo != f || sel_slot != j ||
            sel_hit != tb_want_sel_hit(f, j) || sel_last != last ||
            (sel_hit && (sel_root != tb_want_sel_root(f, j) || sel_pos != tb_want_sel_pos(f, j))))
          fail($sformatf("slot %0d of fo %0d: got fo %0d slot %0d hit %0d root %0d pos %0d last %0d, want hit %0d root %0d pos %0d last %0d",
                         j, f, sel_fo, sel_slot, sel_hit, sel_root, sel_pos, sel_last,
                         tb_want_sel_hit(f, j), tb_want_sel_root(f, j), tb_want_sel_pos(f, j), last));
      end
      sel_count <= sel_count + 1;
      if (sel_last) begin
        sel_done <= sel_done + 1;
        sel_last_cycle <= cycles;
      end
    end
    if (rst_n && dut.u_sic.e_occ_done && dut.u_sic.first_line) first_done_cycle <= cycles;
  end

  // back-pressure on the slots
  always @(negedge clk) begin
    sel_state = sel_state * 1103515245 + 12345;
    sel_ready = !sel_stall || sel_state[20];
  end

  always @(posedge clk) begin
    if (recording && rst_n && sel_valid && sel_ready) events.push_back('{EV_SLOT, cycles - origin});
  end

  task automatic wait_slots(int count_before);
    while (sel_done == count_before) @(negedge clk);
  endtask

  // one two-pass occasion: the first search, the slots, then the second search
  task automatic run_sic(int s, int tag, bit stall);
    int occ_start;
    int slots_before;
    tb_build(s, 1);
    load_context(tag);
    expecting = 1'b1;
    sel_expecting = 1'b1;
    sel_stall = stall;
    sel_count = 0;
    occ_start = occ_count;
    slots_before = sel_done;
    tag_queue.push_back(tag);
    pass_target += 2 * tb_nfo() * tb_nroot();
    occ_profiles.push_back(pass_target);
    tb_set_pass(0);
    search_pass = 1'b0;
    drive(tag);
    wait_slots(slots_before);
    if (!stall) begin
      $display("%s: last slot %0d cycles after the end of the first search (T_SEL = %0d)",
               tb_scenario_name(s), sel_last_cycle - first_done_cycle, T_SEL);
      if (sel_last_cycle - first_done_cycle > T_SEL)
        fail($sformatf("%s: last slot %0d cycles after the first search, above T_SEL", tb_scenario_name(s),
                       sel_last_cycle - first_done_cycle));
    end
    tb_set_pass(1);
    search_pass = 1'b1;
    drive(tag);
    @(negedge clk iff occ_count != occ_start);
    repeat (2) @(negedge clk);
    expecting = 1'b0;
    sel_expecting = 1'b0;
    sel_stall = 1'b0;
    search_pass = 1'b0;
    if (sel_count != tb_nfo() * tb_k())
      fail($sformatf("%s: %0d slots, want %0d", tb_scenario_name(s), sel_count, tb_nfo() * tb_k()));
    if (!tb_intent())
      fail($sformatf("%s: the reference model does not give the case the scenario was built for",
                     tb_scenario_name(s)));
    $display("%s: occasion done %0d cycles after its last pass (T_DL + T_MG = %0d)",
             tb_scenario_name(s), occ_latency, t_dl() + T_MG);
    if (occ_latency > t_dl() + T_MG)
      fail($sformatf("%s: occasion done %0d cycles after its last pass", tb_scenario_name(s),
                     occ_latency));
    occ_latency = 0;
  endtask

  // a reset while the slots of a first search are sent, with the slots counted so far dropped
  task automatic run_sic_reset(int s, int tag);
    tb_build(s, 1);
    load_context(tag);
    expecting = 1'b1;
    sel_expecting = 1'b1;
    sel_count = 0;
    tag_queue.push_back(tag);
    tb_set_pass(0);
    search_pass = 1'b0;
    drive(tag);
    @(negedge clk iff sel_valid);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expecting = 1'b0;
    sel_expecting = 1'b0;
    tag_queue.delete();
    occ_profiles.delete();
    occ_pass_end.delete();
    accepts.delete();
    pass_target = 0;
    presented = 0;
    sel_count = 0;
    occ_latency = 0;
  endtask

  // profiles of one search on the correlator's grid from a given cycle
  task automatic drive_pass_grid(int tag, int due);
    int job = (1 << tb_log2m()) / 4 + 4;
    for (int f = 0; f < tb_nfo(); f++) begin
      for (int r = 0; r < tb_nroot(); r++) begin
        while (cycles < due) @(negedge clk);
        present(tag, f, r);
        due = (accepts[accepts.size()-1] > due ? accepts[accepts.size()-1] : due) + job;
      end
    end
  endtask

  function automatic void reset_run_state();
    accepts.delete();
    tag_queue.delete();
    occ_profiles.delete();
    occ_pass_end.delete();
    events.delete();
    detections = 0;
    pass_target = 0;
    presented = 0;
    slot = 0;
    sel_count = 0;
  endfunction

  // a two-pass occasion from reset on the grid, the second search a fixed time after the
  // last slot; plain runs the second search's profiles alone with K = 0
  task automatic run_sic_timing(int s, int tag, bit plain, output int latency_out);
    int occ_start;
    int slots_before;
    tb_build(s, 1);
    tb_set_plain(plain);
    load_context(tag);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    reset_run_state();
    occ_start = occ_count;
    slots_before = sel_done;
    origin = cycles;
    recording = 1'b1;
    expecting = 1'b1;
    sel_expecting = 1'b1;
    tag_queue.push_back(tag);
    pass_target = (plain ? 1 : 2) * tb_nfo() * tb_nroot();
    occ_profiles.push_back(pass_target);
    search_pass = 1'b0;
    if (!plain) begin
      drive_pass_grid(tag, cycles + 1);
      wait_slots(slots_before);
      if (sel_last_cycle - first_done_cycle > sel_worst) sel_worst = sel_last_cycle - first_done_cycle;
      search_pass = 1'b1;
      tb_set_pass(1);
      drive_pass_grid(tag, sel_last_cycle + 40);
    end else begin
      drive_pass_grid(tag, cycles + 1);
    end
    @(negedge clk iff occ_count != occ_start);
    repeat (2) @(negedge clk);
    expecting = 1'b0;
    sel_expecting = 1'b0;
    recording = 1'b0;
    search_pass = 1'b0;
    tb_set_plain(0);
    latency_out = occ_latency;
    occ_latency = 0;
  endtask

  task automatic check_sic_timing();
    event_t reference[$];
    int latency_two;
    int latency_one;
    for (int k = 0; k < tb_sic_timing_count(); k++) begin
      int s = tb_sic_timing_first() + k;
      event_t two_pass[$];
      run_sic_timing(s, 6, 1'b0, latency_two);
      two_pass = events;
      run_sic_timing(s, 7, 1'b1, latency_one);
      $display("%s: last slot %0d cycles after the first search (T_SEL = %0d), second search done %0d cycles after its last pass, %0d with K = 0 (T_MG = %0d)",
               tb_scenario_name(s), sel_last_cycle - first_done_cycle, T_SEL, latency_two,
               latency_one, T_MG);
      if (latency_two - latency_one > T_MG)
        fail($sformatf("%s: the merge adds %0d cycles", tb_scenario_name(s), latency_two - latency_one));
      if (latency_two > t_dl() + T_MG)
        fail($sformatf("%s: second search done %0d cycles after its last pass", tb_scenario_name(s),
                       latency_two));
      events = two_pass;
      if (k == 0) begin
        reference = events;
        continue;
      end
      if (events.size() != reference.size())
        fail($sformatf("%s: %0d events, %0d with the first kind of data", tb_scenario_name(s),
                       events.size(), reference.size()));
      for (int e = 0; e < events.size() && e < reference.size(); e++) begin
        if (events[e] != reference[e]) begin
          fail($sformatf("%s: event %0d is %s at cycle %0d, %s at cycle %0d with the first kind of data",
                         tb_scenario_name(s), e, events[e].kind.name(), events[e].cycle,
                         reference[e].kind.name(), reference[e].cycle));
          break;
        end
      end
    end
    if (sel_worst > T_SEL) fail($sformatf("last slot %0d cycles after the first search", sel_worst));
  endtask

  // mean and largest interval between accepts once the first profiles have passed
  task automatic check_rate();
    int size = 1 << tb_log2m();
    int last = accepts.size() - 1;
    int widest = 0;
    real mean;
    if (last <= SETTLE) begin
      fail("too few profiles to measure the rate");
      return;
    end
    for (int k = SETTLE + 1; k <= last; k++)
      if (accepts[k] - accepts[k-1] > widest) widest = accepts[k] - accepts[k-1];
    mean = real'(accepts[last] - accepts[SETTLE]) / (last - SETTLE);
    rated++;
    $display("steady state, M=%0d: mean %0.1f, largest %0d cycles per profile, limit %0d", size,
             mean, widest, size / 4 + 4);
    if (mean > size / 4 + 4)
      fail($sformatf("M=%0d: %0.1f cycles per profile, above M/4 + 4 = %0d", size, mean,
                     size / 4 + 4));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (SIC) begin
      for (int c = 0; c < tb_sic_count(); c++) begin
        run_sic(tb_sic_first() + c, c, 1'b0);
        $display("scenario %s done, %0d comparisons, %0d errors", tb_scenario_name(tb_sic_first() + c),
                 compared, errors);
      end
      run_sic(tb_sic_first() + 3, 9, 1'b1);
      $display("scenario %s with back-pressure on the slots done, %0d comparisons, %0d errors",
               tb_scenario_name(tb_sic_first() + 3), compared, errors);
      run_sic_reset(tb_sic_first() + 4, 13);
      run_sic(tb_sic_first() + 3, 14, 1'b0);
      $display("reset while slots are sent, then scenario %s done, %0d comparisons, %0d errors",
               tb_scenario_name(tb_sic_first() + 3), compared, errors);
      // a two-pass occasion between occasions with K = 0
      run(13, 10, 1'b0);
      run_sic(tb_sic_first(), 11, 1'b0);
      run(16, 12, 1'b0);
      check_sic_timing();
      $display("two-pass runs done, %0d comparisons, %0d errors", compared, errors);
    end else if (EDGE || GAP_EDGES) begin
      automatic int first = GAP_EDGES ? tb_gap_edges_first() : tb_edge_first();
      automatic int count = GAP_EDGES ? tb_gap_edges_count() : tb_edge_count();
      for (int c = 0; c < count; c++) begin
        run(first + c, c % 16, 1'b0);
        if (!tb_intent())
          fail($sformatf("%s: the reference model does not give the case the scenario was built for",
                         tb_scenario_name(first + c)));
        $display("scenario %s done, %0d comparisons, %0d errors", tb_scenario_name(first + c),
                 compared, errors);
      end
    end else if (GAP) begin
      automatic int first = NEAR_SHIFT ? tb_near_shift_first() :
                            NEAR_FAR ? tb_near_far_first() : tb_gap_first();
      automatic int count = NEAR_SHIFT ? tb_near_shift_count() :
                            NEAR_FAR ? tb_near_far_count() : tb_gap_count();
      for (int c = 0; c < count; c++) begin
        gap_scenario = first + c;
        run(gap_scenario, c % 16, 1'b0);
        check_reference_truth(gap_scenario);
        if (NEAR_SHIFT && !tb_intent())
          fail($sformatf("%s: the reference model does not give the case the scenario was built for",
                         tb_scenario_name(gap_scenario)));
        $display("scenario %s done, %0d comparisons, %0d errors", tb_scenario_name(gap_scenario),
                 compared, errors);
      end
    end else if (MARGINS) begin
      check_stall = 1'b0;
      check_margins();
      $display("margin runs done, %0d comparisons, %0d errors", compared, errors);
    end else if (TIMING) begin
      check_stall = 1'b0;
      check_timing();
      $display("timing runs done, %0d comparisons, %0d errors", compared, errors);
    end else if (BACK) begin
      run_grid();
    end else if (WORST) begin
      run(tb_last_root(), 9, 1'b0);
      $display("scenario %s done, %0d comparisons, %0d errors", tb_scenario_name(tb_last_root()),
               compared, errors);
    end else if (RATE) begin
      for (int l = 0; l < 4; l++) begin
        run(tb_rate_first() + l, l, 1'b0);
        $display("scenario %s done, %0d comparisons, %0d errors", tb_scenario_name(tb_rate_first() + l),
                 compared, errors);
      end
    end else if (SWEEP) begin
      // one-cycle resets at every phase of a pass and just after it
      for (int d = 0; d < 80; d++) begin
        reset_delay = d;
        reset_width = 1;
        run(16, d % 16, 1'b1);
      end
      $display("reset sweep done, %0d comparisons, %0d errors", compared, errors);
    end else begin
      for (int s = 0; s < tb_scenario_count(); s++) begin
        run(s, s % 16, 1'b0);
        $display("scenario %0d (%s) done, %0d comparisons, %0d errors", s, tb_scenario_name(s),
                 compared, errors);
      end
      run(16, 5, 1'b1);
      $display("reset in mid-profile done, %0d comparisons, %0d errors", compared, errors);
    end
    if (errors == 0 && compared > 0 && (!RATE || rated == 4)) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches in %0d comparisons", errors, compared);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
