`include "ipr_defs.vh"

module tb_admission;

  import "DPI-C" function void adm_ref_reset();
  import "DPI-C" function void adm_ref_word(
    input int i,
    input int w
  );
  import "DPI-C" function void adm_ref_jump(input int now);
  import "DPI-C" function void adm_ref_advance(input int now);
  import "DPI-C" function longint adm_ref_place(
    input int map_count,
    input int map_sfn,
    input int map_fsample,
    input int toffset
  );
  import "DPI-C" function longint adm_ref_get(input int what);
  import "DPI-C" function int adm_ref_decide(
    input int map_count,
    input int map_sfn,
    input int map_fsample,
    input int now,
    input int locked,
    input int toffset,
    input int limit_short,
    input int limit_long,
    input int fabric
  );
  import "DPI-C" function int adm_ref_selftest();

  localparam int MAXD = 800;
  localparam int FRAME = 1228800;
  localparam int SUBFRAME = 122880;
  localparam longint WATCHDOG = 8000000;

  localparam int G_ARM = 0, G_SEQ = 1, G_LAST = 2, G_LSYM = 3, G_BOUND = 4, G_DEC = 5;
  localparam int G_FFT = 6, G_IFFT = 7, G_LONG = 8, G_KEPT = 9, G_BOUND_FIELD = 10;
  localparam int G_CP_EXT = 11, G_LAST_WINDOWS = 13, G_DRAIN = 14, G_ORDER_END = 15;
  localparam int G_MOST_WINDOWS = 16, G_K = 17, G_HALF = 18, G_DOUBLE = 19, G_HALF_LATE = 20;
  localparam int G_CORR_END = 21, G_DET_FREE = 22, G_OVER_LIMIT = 23;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic soft_stop = 1'b0;
  logic desc_valid = 1'b0;
  logic desc_ready;
  logic [127:0] desc_data = '0;
  logic desc_last = 1'b0;
  logic [15:0] desc_index = '0;
  logic [`IPR_SH_W-1:0] shadow_act;
  logic tm_locked = 1'b1;
  logic tm_jump = 1'b0;
  logic [31:0] tm_count;
  logic [9:0] tm_sfn;
  logic [20:0] tm_fsample;
  logic ctx_free_valid;
  logic [3:0] ctx_free_tag;
  logic ctx_wr;
  logic [3:0] ctx_tag;
  logic [`IPR_CX_W-1:0] ctx_hdr;
  logic rt_we;
  logic [9:0] rt_addr;
  logic [15:0] rt_data;
  logic rt_flush;
  logic pt_we;
  logic [9:0] pt_addr;
  logic [63:0] pt_data;
  logic pt_flush;
  logic tok_valid;
  logic tok_ready;
  logic [`IPR_TK_W-1:0] tok_data;
  logic arm_valid;
  logic arm_ready;
  logic [3:0] arm_tag;
  logic [31:0] arm_time;
  logic arm_fire = 1'b0;
  logic cancel_valid = 1'b0;
  logic ev_accept;
  logic ev_reject;
  logic adm_idle;

  ipr_admission dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_stop     (soft_stop),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_data     (desc_data),
      .desc_last     (desc_last),
      .desc_index    (desc_index),
      .shadow_act    (shadow_act),
      .tm_locked     (tm_locked),
      .tm_jump       (tm_jump),
      .tm_count      (tm_count),
      .tm_sfn        (tm_sfn),
      .tm_fsample    (tm_fsample),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_tag  (ctx_free_tag),
      .ctx_wr        (ctx_wr),
      .ctx_tag       (ctx_tag),
      .ctx_hdr       (ctx_hdr),
      .rt_we         (rt_we),
      .rt_addr       (rt_addr),
      .rt_data       (rt_data),
      .rt_flush      (rt_flush),
      .pt_we         (pt_we),
      .pt_addr       (pt_addr),
      .pt_data       (pt_data),
      .pt_flush      (pt_flush),
      .tok_valid     (tok_valid),
      .tok_ready     (tok_ready),
      .tok_data      (tok_data),
      .arm_valid     (arm_valid),
      .arm_ready     (arm_ready),
      .arm_tag       (arm_tag),
      .arm_time      (arm_time),
      .arm_fire      (arm_fire),
      .cancel_valid  (cancel_valid),
      .ev_accept     (ev_accept),
      .ev_reject     (ev_reject),
      .adm_idle      (adm_idle)
  );

  int errors = 0;
  int compares = 0;
  longint cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  task automatic check(input string what, input longint got, input longint exp);
    compares++;
    if (got !== exp) fail($sformatf("%s: got %0d expected %0d", what, got, exp));
  endtask

  // shadow set
  int toffset = 0;
  int limit_short = 24576;
  int limit_long = 73728;
  int fabric = 4096;
  always_comb begin
    shadow_act = '0;
    shadow_act[`IPR_SH_ALPHA] = 16'h0300;
    shadow_act[`IPR_SH_BETA] = 16'h0a00;
    shadow_act[`IPR_SH_LIM_SHORT] = limit_short[19:0];
    shadow_act[`IPR_SH_LIM_LONG] = limit_long[19:0];
    shadow_act[`IPR_SH_TOFFSET] = toffset[17:0];
    shadow_act[`IPR_SH_FABRIC] = fabric[15:0];
  end

  // time base, the count runs on through a jump and only the labels move
  longint count = 64'd3000000;
  longint count_step = 1;
  longint label_off = 64'd0;
  int phase = 0;
  // while the arm queue is full the count skips to just before its head,
  // which only shortens the wait for the next arm
  logic [31:0] arm_queue[$];
  always @(posedge clk) begin
    phase <= (phase + 1) % 4;
    if (phase == 3) begin
      if (arm_queue.size() == 16 && longint'(arm_queue[0]) - 8 > count + 1)
        count <= longint'(arm_queue[0]) - 8;
      else count <= count + count_step;
    end
  end
  always_comb begin
    tm_count = count[31:0];
    tm_fsample = 21'((count + label_off) % FRAME);
    tm_sfn = 10'(((count + label_off) / FRAME) % 1024);
  end

  function automatic longint labelled_now();
    return count + label_off;
  endfunction

  // arm queue model
  // an entry fires in the first cycle of its arm count unless a jump comes
  // with that count, a jump cancels every entry, and a passed entry is late
  int arm_ready_pct = 80;
  int drain_left = 0;
  longint last_fired = -1;
  longint last_cancelled = -1;

  always @(negedge clk) begin
    arm_fire <= 1'b0;
    cancel_valid <= 1'b0;
    if (rst_n && arm_queue.size() != 0) begin
      if (drain_left != 0) cancel_valid <= 1'b1;
      else if (!tm_jump && phase == 0 && tm_count == arm_queue[0]) arm_fire <= 1'b1;
      else if ($signed(arm_queue[0] - tm_count) < 0) cancel_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_queue.delete();
      drain_left = 0;
    end else begin
      if (arm_fire) last_fired = arm_queue.pop_front();
      if (cancel_valid) last_cancelled = arm_queue.pop_front();
      if (tm_jump) drain_left = arm_queue.size();
      else if (cancel_valid && drain_left != 0) drain_left--;
      if (arm_valid && arm_ready) arm_queue.push_back(arm_time);
    end
    arm_ready <= ($urandom_range(0, 99) < arm_ready_pct) && arm_queue.size() < 16;
  end

  // jump at the first cycle of a count, as the slot timer does
  task automatic time_jump(input longint shift);
    @(posedge clk);
    while (phase != 3) @(posedge clk);
    label_off <= label_off + shift;
    tm_jump   <= 1'b1;
    adm_ref_jump(int'(count + count_step));
    @(posedge clk);
    tm_jump <= 1'b0;
  endtask

  // context table model
  bit busy[16];
  longint release_at[16];
  bit hold_release = 1'b0;
  logic [15:0] rt_mem[1024];
  logic [63:0] pt_mem[1024];
  logic free_valid_q;
  logic [3:0] free_tag_q;

  always @(posedge clk) begin
    free_valid_q = 1'b0;
    free_tag_q   = 4'd0;
    for (int t = 15; t >= 0; t--) begin
      if (!busy[t]) begin
        free_valid_q = 1'b1;
        free_tag_q   = 4'(t);
      end
    end
    ctx_free_valid <= rst_n && free_valid_q;
    ctx_free_tag   <= free_tag_q;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rt_we) begin
        if (busy[rt_addr[9:6]]) fail("root table write into a busy context");
        rt_mem[rt_addr] <= rt_data;
      end
      if (pt_we) begin
        if (busy[pt_addr[9:6]]) fail("preamble table write into a busy context");
        pt_mem[pt_addr] <= pt_data;
      end
      for (int t = 0; t < 16; t++) begin
        if (busy[t] && !hold_release && release_at[t] <= cycle) busy[t] <= 1'b0;
      end
      if (ctx_wr) begin
        if (busy[ctx_tag]) fail("context allocated twice");
        busy[ctx_tag] <= 1'b1;
        release_at[ctx_tag] <= cycle + 40 + $urandom_range(0, 1500);
      end
    end
  end

  // table runs and flushes
  // A descriptor writes its used entries in slot order from slot 0 into one
  // context, or nothing when it passes without a context. A run of odd length
  // is closed by a flush alone in the clock after its last write, and no other
  // clock carries a flush.
  int rt_run = 0;
  int pt_run = 0;
  logic [3:0] rt_run_tag;
  logic [3:0] pt_run_tag;
  bit rt_flush_due = 1'b0;
  bit pt_flush_due = 1'b0;
  int rt_flushes = 0;
  int pt_flushes = 0;
  int rt_even_runs = 0;
  int pt_even_runs = 0;

  function automatic int used_entries(input int field);
    return field > 64 ? 64 : field;
  endfunction

  task automatic table_run_end(input string name, input int d, input int run, input int used,
                               input bit accepted);
    compares++;
    if (accepted ? run != used : (run != 0 && run != used))
      fail($sformatf("descriptor %0d wrote %0d %s table entries of %0d", d, run, name, used));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_run = 0;
      pt_run = 0;
      rt_flush_due = 1'b0;
      pt_flush_due = 1'b0;
    end else begin
      int d;
      int used;
      d = n_done;

      compares++;
      if (rt_flush !== rt_flush_due)
        fail($sformatf("root table flush %b, expected %b", rt_flush, rt_flush_due));
      if (rt_flush) rt_flushes++;
      rt_flush_due = 1'b0;
      if (rt_we) begin
        used = used_entries(int'(dmem[d][1][6:0]));
        if (rt_flush) fail("root table flush with a write");
        if (rt_run == 0) rt_run_tag = rt_addr[9:6];
        check("root table slot", rt_addr[5:0], rt_run);
        check("root table run tag", rt_addr[9:6], rt_run_tag);
        rt_run++;
        rt_flush_due = (rt_run == used) && (used % 2 == 1);
      end

      compares++;
      if (pt_flush !== pt_flush_due)
        fail($sformatf("preamble table flush %b, expected %b", pt_flush, pt_flush_due));
      if (pt_flush) pt_flushes++;
      pt_flush_due = 1'b0;
      if (pt_we) begin
        used = used_entries(int'(dmem[d][1][14:8]));
        if (pt_flush) fail("preamble table flush with a write");
        if (pt_run == 0) pt_run_tag = pt_addr[9:6];
        check("preamble table slot", pt_addr[5:0], pt_run);
        check("preamble table run tag", pt_addr[9:6], pt_run_tag);
        pt_run++;
        pt_flush_due = (pt_run == used) && (used % 2 == 1);
      end

      if (tok_valid) begin
        bit accepted;
        accepted = tok_data[`IPR_TK_ACCEPT];
        table_run_end("root", d, rt_run, used_entries(int'(dmem[d][1][6:0])), accepted);
        table_run_end("preamble", d, pt_run, used_entries(int'(dmem[d][1][14:8])), accepted);
        if (rt_run != 0 && rt_run % 2 == 0) rt_even_runs++;
        if (pt_run != 0 && pt_run % 2 == 0) pt_even_runs++;
        rt_run = 0;
        pt_run = 0;
      end
    end
  end

  // token and arm sinks
  int tok_ready_pct = 80;
  always @(posedge clk) begin
    tok_ready <= ($urandom_range(0, 99) < tok_ready_pct);
  end

  // descriptor store
  bit [31:0] dmem[MAXD][176];
  int n_built = 0;
  int n_sent = 0;
  int n_done = 0;
  int gap_pct = 20;

  int dut_beat = 0;
  logic fired = 1'b0;
  logic [3:0] arm_tag_q;
  int reason_of[MAXD];
  bit drain_of[MAXD];
  longint windows_of[MAXD];
  longint most_of[MAXD];
  longint bound_seen[MAXD];
  longint last_of[MAXD];
  longint arm_of[MAXD];
  longint end_of[MAXD];
  int half_of[MAXD];
  bit double_of[MAXD];
  bit half_late_of[MAXD];
  bit over_limit_of[MAXD];
  longint reference_bound[MAXD];
  longint corr_end_of[MAXD];
  int drain_seen = 0;

  // frame mapping sample of the descriptor in flight
  longint map_count;
  int map_sfn;
  int map_fsample;
  bit header_seen = 1'b0;
  logic jump_q = 1'b0;
  longint count_q;
  logic locked_q;
  // a verdict fixed before the push is taken from the model at that count
  int late_ref_index = -1;
  longint late_ref_count;

  always @(posedge clk) begin
    jump_q   <= tm_jump;
    count_q  <= count;
    locked_q <= tm_locked;
    if (desc_valid && desc_ready && dut_beat == 2) begin
      map_count <= count;
      map_sfn <= tm_sfn;
      map_fsample <= tm_fsample;
      header_seen <= 1'b1;
    end else if (jump_q && header_seen) begin
      map_count <= count;
      map_sfn <= tm_sfn;
      map_fsample <= tm_fsample;
    end
    if (tok_valid && tok_ready) header_seen <= 1'b0;
  end

  // beat driver
  always @(posedge clk) begin
    fired <= desc_valid && desc_ready;
    if (rst_n) begin
      if (desc_valid && desc_ready) begin
        if (dut_beat == 43) begin
          dut_beat <= 0;
          n_sent   <= n_sent + 1;
        end else begin
          dut_beat <= dut_beat + 1;
        end
      end
    end
  end

  always @(negedge clk) begin
    int d;
    int b;
    d = n_sent;
    b = dut_beat;
    if (desc_valid && !fired) begin
      desc_valid <= 1'b1;
    end else if (rst_n && d < n_built && $urandom_range(0, 99) >= gap_pct) begin
      desc_valid <= 1'b1;
      desc_data  <= {dmem[d][4*b+3], dmem[d][4*b+2], dmem[d][4*b+1], dmem[d][4*b]};
      desc_last  <= (b == 43);
      desc_index <= 16'(d);
    end else begin
      desc_valid <= 1'b0;
      desc_last  <= 1'b0;
    end
  end

  // reference check at every token
  int reason_seen[8];
  int accepted_budget_case[4];
  int pending_ctx = 0;
  int borrow_seen = 0;
  int carry_seen = 0;
  int pending_d = 0;

  always @(posedge clk) begin
    if (rst_n && tok_valid) begin
      int d;
      int reason;
      longint arm;
      longint prefix;
      longint start_low;
      if (!tok_ready) fail("token offered without ready");
      d = n_done;
      check("token index", tok_data[`IPR_TK_DINDEX], d);
      for (int i = 0; i < 176; i++) adm_ref_word(i, dmem[d][i]);
      reason = adm_ref_decide(
        int'(map_count),
        map_sfn,
        map_fsample,
        int'((d == late_ref_index) ? late_ref_count : count_q),
        locked_q,
        toffset,
        limit_short,
        limit_long,
        fabric
      );
      check($sformatf("descriptor %0d reason", d), tok_data[`IPR_TK_REASON], reason);
      reason_seen[reason]++;
      reason_of[d] = reason;
      windows_of[d] = adm_ref_get(G_LAST_WINDOWS);
      most_of[d] = adm_ref_get(G_MOST_WINDOWS);
      last_of[d] = adm_ref_get(G_LAST);
      arm_of[d] = adm_ref_get(G_ARM);
      end_of[d] = adm_ref_get(G_ORDER_END);
      drain_of[d] = (adm_ref_get(G_DRAIN) != 0);
      half_of[d] = int'(adm_ref_get(G_HALF));
      double_of[d] = (adm_ref_get(G_DOUBLE) != 0);
      half_late_of[d] = (adm_ref_get(G_HALF_LATE) != 0);
      over_limit_of[d] = (adm_ref_get(G_OVER_LIMIT) != 0);
      reference_bound[d] = adm_ref_get(G_BOUND);
      corr_end_of[d] = adm_ref_get(G_CORR_END);
      if (reason == 0 && adm_ref_get(G_DRAIN) != 0) drain_seen++;
      check("accept flag", tok_data[`IPR_TK_ACCEPT], reason == 0);
      check("token lsym", tok_data[`IPR_TK_LSYM], adm_ref_get(G_LSYM));
      check("token fdm", tok_data[`IPR_TK_FDM_LOG2], dmem[d][0][6:5]);
      check("token sfn", tok_data[`IPR_TK_SFN], dmem[d][2][9:0]);
      check("token subframe", tok_data[`IPR_TK_SUBFRAME], dmem[d][2][13:10]);
      check("token nslot", tok_data[`IPR_TK_NSLOT], dmem[d][2][14]);
      check("token nt", tok_data[`IPR_TK_NT], dmem[d][2][22:20]);
      check("token cookie", tok_data[`IPR_TK_COOKIE], dmem[d][1][31:16]);
      check("token smask", tok_data[`IPR_TK_SMASK], dmem[d][0][23:16]);
      check("arm with accept", arm_valid, reason == 0);
      prefix = adm_ref_get(G_CP_EXT) + toffset;
      start_low = (adm_ref_get(G_SEQ) - prefix) & 64'hfffff;
      if (reason == 0 && prefix < 0 && start_low < -prefix) borrow_seen++;
      if (reason == 0 && prefix > 0 && start_low + prefix >= 64'h100000) carry_seen++;
      if (reason == 0) begin
        if (!arm_ready) fail("arm entry offered without ready");
        check("arm time", arm_time, adm_ref_get(G_ARM) & 32'hffffffff);
        check("arm tag", arm_tag, tok_data[`IPR_TK_TAG]);
        pending_ctx <= 1;
        pending_d   <= d;
      end
      n_done <= n_done + 1;
    end else if (rst_n && arm_valid) begin
      fail("arm entry without token");
    end
  end

  // context header and tables, one cycle after the accept
  always @(posedge clk) begin
    if (rst_n && pending_ctx) begin
      int d;
      d = pending_d;
      pending_ctx <= 0;
      check("context write", ctx_wr, 1);
      check("context tag", ctx_tag, arm_tag_q);
      check("cx arm", ctx_hdr[`IPR_CX_ARM_T], adm_ref_get(G_ARM) & 32'hffffffff);
      check("cx seq", ctx_hdr[`IPR_CX_SEQ_T], adm_ref_get(G_SEQ) & 32'hffffffff);
      check("cx last", ctx_hdr[`IPR_CX_LAST_T], adm_ref_get(G_LAST) & 32'hffffffff);
      check("cx bound", ctx_hdr[`IPR_CX_BOUND], adm_ref_get(G_BOUND_FIELD));
      bound_seen[d] = ctx_hdr[`IPR_CX_BOUND];
      check("cx lsym", ctx_hdr[`IPR_CX_LSYM], adm_ref_get(G_LSYM));
      check("cx dec", ctx_hdr[`IPR_CX_DEC], adm_ref_get(G_DEC));
      check("cx fft", ctx_hdr[`IPR_CX_FFT_LOG2], adm_ref_get(G_FFT));
      check("cx ifft", ctx_hdr[`IPR_CX_IFFT_LOG2], adm_ref_get(G_IFFT));
      check("cx long", ctx_hdr[`IPR_CX_LONG], adm_ref_get(G_LONG));
      check("cx kept", ctx_hdr[`IPR_CX_KEPT], adm_ref_get(G_KEPT));
      check("cx k", ctx_hdr[`IPR_CX_K], adm_ref_get(G_K));
      check("cx half", ctx_hdr[`IPR_CX_HALF], adm_ref_get(G_HALF));
      check("cx double", ctx_hdr[`IPR_CX_DOUBLE], adm_ref_get(G_DOUBLE));
      check("cx scs", ctx_hdr[`IPR_CX_SCS], dmem[d][0][1:0]);
      check("cx lcode", ctx_hdr[`IPR_CX_LCODE], dmem[d][0][3:2]);
      check("cx wide", ctx_hdr[`IPR_CX_WIDE], dmem[d][0][4]);
      check("cx nrep", ctx_hdr[`IPR_CX_NREP], dmem[d][0][11:8]);
      check("cx nroot", ctx_hdr[`IPR_CX_NROOT], dmem[d][1][6:0]);
      check("cx npre", ctx_hdr[`IPR_CX_NPRE], dmem[d][1][14:8]);
      check("cx nco", ctx_hdr[`IPR_CX_NCO], dmem[d][6]);
      check("cx dindex", ctx_hdr[`IPR_CX_DINDEX], d);
      check("cx bin0", ctx_hdr[`IPR_CX_BIN0], dmem[d][7][12:0]);
      check("cx bin7", ctx_hdr[`IPR_CX_BIN7], dmem[d][10][28:16]);
      for (int r = 0; r < dmem[d][1][6:0]; r++) begin
        check("root table", rt_mem[{ctx_tag, 6'(r)}], dmem[d][16+r/2][16*(r%2)+:16]);
      end
      for (int p = 0; p < dmem[d][1][14:8]; p++) begin
        check("preamble table", pt_mem[{ctx_tag, 6'(p)}], {dmem[d][49+2*p], dmem[d][48+2*p]});
      end
    end
  end

  always @(posedge clk) arm_tag_q <= arm_tag;

  // descriptor construction
  typedef struct {
    int scs, lcode, wide, fdm_log2, nrep, smask, nroot, npre;
    int sfn, subframe, nslot, l0, nt, ndur, cp, nu;
    int bin0;
    int k;
  } desc_t;

  function automatic int seq_len(int lcode);
    case (lcode)
      0: return 139;
      1: return 571;
      2: return 839;
      default: return 1151;
    endcase
  endfunction

  function automatic int fft_of(int scs, int lcode, int wide);
    if (scs == 0) return 8192;
    if (scs == 1) return wide ? 8192 : 2048;
    if (scs == 2) return wide ? 8192 : 4096;
    return wide ? 4096 : 2048;
  endfunction

  function automatic int nu_of(int scs);
    case (scs)
      0: return 98304;
      1: return 24576;
      2: return 8192;
      default: return 4096;
    endcase
  endfunction

  // a default descriptor of the given mode, FDM 1, one stream, one root
  function automatic desc_t base_desc(int scs, int lcode, int wide, int nrep, int cp);
    desc_t x;
    x.scs = scs;
    x.lcode = lcode;
    x.wide = wide;
    x.fdm_log2 = 0;
    x.nrep = nrep;
    x.smask = 1;
    x.nroot = 1;
    x.npre = 1;
    x.sfn = 0;
    x.subframe = 0;
    x.nslot = 0;
    x.l0 = 0;
    x.nt = 0;
    x.ndur = 0;
    x.cp = cp;
    x.nu = nu_of(scs);
    x.bin0 = -(seq_len(lcode) / 2);
    x.k = 0;
    return x;
  endfunction

  // place the subframe of the occasion at least ahead samples from now
  longint plan_pos = 0;
  function automatic void place(inout desc_t x, input longint ahead, input int spacing);
    longint pos;
    pos = labelled_now() + ahead;
    if (plan_pos > pos) pos = plan_pos;
    pos = ((pos + SUBFRAME - 1) / SUBFRAME) * SUBFRAME;
    x.sfn = int'((pos / FRAME) % 1024);
    x.subframe = int'((pos % FRAME) / SUBFRAME);
    plan_pos = pos + longint'(spacing) * SUBFRAME;
  endfunction

  task automatic build(input desc_t x, input int mutate = 0);
    int d;
    int len;
    int fo;
    d   = n_built;
    len = seq_len(x.lcode);
    fo  = 1 << x.fdm_log2;
    if (d >= MAXD) $fatal(1, "descriptor store full");
    for (int i = 0; i < 176; i++) dmem[d][i] = $urandom();
    for (int i = 0; i < 16; i++) dmem[d][i] = 32'd0;
    dmem[d][0] = x.scs | (x.lcode << 2) | (x.wide << 4) | (x.fdm_log2 << 5) | (x.nrep << 8) |
        (x.k << 12) | (x.smask << 16);
    dmem[d][1] = x.nroot | (x.npre << 8) | (($urandom() & 32'hffff) << 16);
    dmem[d][2] = x.sfn | (x.subframe << 10) | (x.nslot << 14) | (x.l0 << 16) | (x.nt << 20) |
        (x.ndur << 24);
    dmem[d][3] = x.cp;
    dmem[d][4] = x.nu;
    dmem[d][5] = 1000;
    dmem[d][6] = $urandom();
    for (int f = 0; f < 8; f++) begin
      int b;
      b = x.bin0 + f * (len + 2) - (fo - 1) * (len + 2) / 2;
      dmem[d][7+f/2][16*(f%2)+:16] = 16'(b);
    end
    for (int r = 0; r < 64; r++) begin
      dmem[d][16+r/2][16*(r%2)+:16] = 16'($urandom_range(1, len - 1));
    end
    for (int p = 0; p < 64; p++) begin
      bit [63:0] e;
      int root;
      int nalias;
      root = (p * x.nroot) / (x.npre > 0 ? x.npre : 1);
      if (root > 63) root = 63;
      nalias = $urandom_range(0, 2);
      e = {$urandom(), $urandom()};
      e[5:0] = 6'(root);
      e[7:6] = 2'd0;
      e[18:8] = 11'($urandom_range(0, len - 1));
      e[19] = 1'b0;
      e[30:20] = 11'($urandom_range(0, len));
      e[31] = 1'b0;
      e[33:32] = 2'(nalias);
      e[44:34] = 11'($urandom_range(0, len - 1));
      e[55:45] = 11'($urandom_range(0, len - 1));
      {dmem[d][49+2*p], dmem[d][48+2*p]} = e;
    end
    apply_mutation(d, mutate, len);
    n_built++;
  endtask

  // invalid and region variants, numbered from 1
  localparam int N_MUTATIONS = 26;
  task automatic apply_mutation(input int d, input int mutate, input int len);
    int nroot;
    int npre;
    nroot = dmem[d][1][6:0];
    npre  = dmem[d][1][14:8];
    case (mutate)
      1: dmem[d][0][1:0] = 2'd0;  // mode outside the table
      2: dmem[d][4] = dmem[d][4] + 1;
      3: dmem[d][0][11:8] = 4'd0;
      4: dmem[d][0][11:8] = 4'd13;
      5: dmem[d][0][23:16] = 8'd0;
      6: dmem[d][1][6:0] = 7'd0;
      7: dmem[d][1][6:0] = 7'd65;
      8: dmem[d][1][14:8] = 7'd0;
      9: dmem[d][1][14:8] = 7'd65;
      10: dmem[d][2][19:16] = 4'd14;
      11: dmem[d][2][13:10] = 4'd10;
      12: begin  // l beyond the subframe
        dmem[d][2][19:16] = 4'd13;
        dmem[d][2][22:20] = 3'd6;
        dmem[d][2][27:24] = 4'd4;
      end
      13: dmem[d][16+(nroot-1)/2][16*((nroot-1)%2)+:16] = 16'd0;
      14: dmem[d][16+(nroot-1)/2][16*((nroot-1)%2)+:11] = 11'(len);
      15: dmem[d][48+2*(npre-1)][5:0] = 6'(nroot);
      16: begin
        dmem[d][48][5:0] = 6'd1;
        dmem[d][50][5:0] = 6'd0;
        dmem[d][1][6:0]  = 7'd2;
        dmem[d][1][14:8] = 7'd2;
      end
      17: dmem[d][48+2*(npre-1)][18:8] = 11'(len);
      18: dmem[d][48+2*(npre-1)][30:20] = 11'(len + 1);
      19: dmem[d][49+2*(npre-1)][1:0] = 2'd3;
      20: begin
        dmem[d][49+2*(npre-1)][1:0]  = 2'd1;
        dmem[d][49+2*(npre-1)][12:2] = 11'(len);
      end
      21: begin
        dmem[d][49+2*(npre-1)][1:0]   = 2'd2;
        dmem[d][49+2*(npre-1)][23:13] = 11'(len);
      end
      22: dmem[d][7][15:0] = 16'hf000;  // region, below the band
      23: dmem[d][7][15:0] = 16'(870 - len + 2);  // region, one bin above
      25: dmem[d][7][15:0] = 16'(870 - len + 1);  // highest bin on the limit
      24: dmem[d][2][14] = 1'b1;  // nslot with mu 0 on a 15 kHz mode
      26: dmem[d][0][14:12] = 3'($urandom_range(5, 7));
      default: ;
    endcase
  endtask

  // first bins of a row of occasions in a shuffled order, each gaps[k] bins
  // after the one before it, and the unused bins on top of occasion 0
  task automatic build_row(input desc_t x, input int gaps[8]);
    int d;
    int len;
    int fo;
    int order [8];
    int first [8];
    int start;
    int width;
    d   = n_built;
    len = seq_len(x.lcode);
    fo  = 1 << x.fdm_log2;
    for (int k = 0; k < 8; k++) order[k] = k;
    for (int k = fo - 1; k > 0; k--) begin
      int j;
      int t;
      j = $urandom_range(0, k);
      t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
    width = len;
    for (int k = 1; k < fo; k++) width += len + gaps[k];
    start = -(width / 2);
    for (int k = 0; k < fo; k++) begin
      if (k > 0) start += len + gaps[k];
      first[order[k]] = start;
    end
    for (int f = fo; f < 8; f++) first[f] = first[0];
    build(x);
    for (int f = 0; f < 8; f++) dmem[d][7+f/2][16*(f%2)+:16] = 16'(first[f]);
  endtask

  // a mode of each sequence length with the widest transform
  function automatic desc_t mode_of(int lcode);
    case (lcode)
      0: return base_desc(3, 0, 0, 2, 576);
      1: return base_desc(3, 1, 1, 2, 576);
      2: return base_desc(0, 2, 0, 1, 4 * 3168);
      default: return base_desc(2, 3, 1, 2, 4 * 288);
    endcase
  endfunction

  function automatic bit row_fits(desc_t x);
    int limit;
    int width;
    limit = fft_of(x.scs, x.lcode, x.wide) == 2048 ? 870 :
        fft_of(x.scs, x.lcode, x.wide) == 4096 ? 1740 : 3481;
    width = seq_len(x.lcode) << x.fdm_log2;
    return -(width / 2) >= -limit && width - 1 - width / 2 <= limit;
  endfunction

  // the last on_last preambles on root NROOT - 1 with nalias alias windows
  // each, the others spread over the lower roots with random alias windows
  task automatic build_last_root(input desc_t x, input int on_last, input int nalias);
    int d;
    int others;
    d = n_built;
    others = x.npre - on_last;
    build(x);
    for (int p = 0; p < x.npre; p++) begin
      int root;
      if (p >= others) root = x.nroot - 1;
      else root = (p * (x.nroot - 1)) / others;
      dmem[d][48+2*p][5:0] = 6'(root);
      if (p >= others) dmem[d][49+2*p][1:0] = 2'(nalias);
    end
  endtask

  // largest number of windows of one root, counted from the stored table
  function automatic int most_windows(input int d);
    int count[64];
    int most;
    most = 0;
    foreach (count[r]) count[r] = 0;
    for (int p = 0; p < int'(dmem[d][1][14:8]); p++) begin
      int root;
      root = int'(dmem[d][48+2*p][5:0]);
      count[root] += 1 + int'(dmem[d][49+2*p][1:0]);
      if (count[root] > most) most = count[root];
    end
    return most;
  endfunction

  // the short target of the worked numbers, 24,260 clocks with 16 windows
  function automatic desc_t short_target();
    desc_t x;
    x = base_desc(3, 0, 0, 2, 576);
    x.fdm_log2 = 3;
    x.smask = 8'hff;
    x.nroot = 4;
    x.npre = 64;
    return x;
  endfunction

  // descriptors of the cancellation cases and their preambles on the last root
  function automatic desc_t sic_desc(input int m);
    desc_t x;
    case (m)
      0: begin
        x = base_desc(0, 2, 0, 1, 4 * 3168);
        x.smask = 8'hff;
        x.nroot = 8;
      end
      1: begin
        x = base_desc(3, 0, 0, 2, 576);
        x.fdm_log2 = 1;
        x.smask = 8'hff;
        x.nroot = 4;
      end
      2: begin
        x = base_desc(3, 1, 1, 2, 576);
        x.fdm_log2 = 2;
        x.smask = 8'h0f;
        x.nroot = 2;
      end
      3: begin
        x = base_desc(2, 3, 1, 2, 4 * 288);
        x.fdm_log2 = 1;
        x.smask = 8'h03;
        x.nroot = 2;
      end
      default: x = short_target();
    endcase
    x.npre = (m == 2 || m == 3) ? 16 : 64;
    return x;
  endfunction

  function automatic int sic_last(input int m);
    case (m)
      0: return 8;
      2, 3: return 8;
      default: return 16;
    endcase
  endfunction

  // the store half rule, F (ceil(L/4) + 1) above 844 words takes both halves
  function automatic bit takes_both(input desc_t x);
    return ((1 << x.fdm_log2) * ((seq_len(x.lcode) + 3) / 4 + 1)) > 844;
  endfunction

  // the core reset, alone or as a soft reset that stops the intake first
  task automatic unit_reset(input bit stop_first);
    wait_idle();
    if (stop_first) begin
      soft_stop <= 1'b1;
      repeat (10) @(posedge clk);
    end
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    adm_ref_reset();
    rst_n <= 1'b1;
    soft_stop <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  task automatic wait_done(input int target);
    while (n_done < target) @(posedge clk);
  endtask

  task automatic wait_idle();
    wait_done(n_built);
    repeat (4) @(posedge clk);
  endtask

  // 38.211 formats: cyclic prefix in kappa units and repetitions
  int short_cp[9] = '{288, 576, 864, 216, 360, 504, 936, 1240, 2048};
  int short_rep[9] = '{2, 4, 6, 2, 4, 6, 12, 1, 4};
  int long_cp[4] = '{3168, 21024, 4688, 3168};
  int long_rep[4] = '{1, 2, 4, 4};

  desc_t x;
  int budget_index[4];
  int row_start;
  int row_seen[8];
  int late_index;
  int wrap_index;
  longint wrap_late_from;
  int worked_index[8];
  int last_index[4][3];
  int empty_index;
  int single_index;
  int heavy_index[2];
  int jump_index;
  int drain_index;
  int armed_index;
  int order_index[2];
  int size_index[4][2];
  int sic_index[5][5];
  int sic_late_seen;
  int sic_accept_seen;

  initial begin
    for (int t = 0; t < 16; t++) begin
      busy[t] = 1'b0;
      release_at[t] = 0;
    end
    if (adm_ref_selftest() != 0) fail("reference model disagrees with the specified numbers");
    compares++;
    adm_ref_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // waiting for contexts, then late while waiting
    hold_release = 1'b1;
    begin
      longint start;
      start = ((labelled_now() + 20000 + SUBFRAME - 1) / SUBFRAME) * SUBFRAME;
      if (plan_pos > start) start = plan_pos;
      // sixteen C0 occasions two symbols apart take every context
      for (int n = 0; n < 17; n++) begin
        int l;
        l = (2 * n) % 28;
        x = base_desc(3, 0, 0, 1, 2480);
        x.sfn = int'(((start + (n / 14) * SUBFRAME) / FRAME) % 1024);
        x.subframe = int'(((start + (n / 14) * SUBFRAME) % FRAME) / SUBFRAME);
        x.l0 = l % 14;
        x.nslot = l / 14;
        if (n == 16) begin
          x.l0 = 8;
          x.nslot = 0;
          late_index = n_built;
        end
        build(x);
      end
      plan_pos = start + 2 * SUBFRAME;
    end
    wait_done(n_built - 1);
    repeat (4) @(posedge clk);
    check("contexts all taken", ctx_free_valid, 0);
    x = base_desc(3, 0, 0, 2, 576);
    place(x, 300000, 1);
    build(x);
    wait_done(n_built - 1);
    check("late while waiting", reason_of[late_index], 3);
    repeat (3000) @(posedge clk);
    check("descriptor held while no context is free", n_done, n_built - 1);
    hold_release = 1'b0;
    wait_idle();
    check("accepted after a context is freed", reason_of[n_built-1], 0);

    // every format at its spacings, l = 0 and a later symbol
    for (int k = 0; k < 4; k++) begin
      for (int w = 0; w < ((k == 3) ? 2 : 1); w++) begin
        x = base_desc(k == 3 ? 1 : 0, 2, w, long_rep[k], 4 * long_cp[k]);
        x.l0 = (k == 1) ? 0 : 2;
        place(x, 40000, 5);
        build(x);
      end
    end
    for (int k = 0; k < 9; k++) begin
      for (int scs = 2; scs <= 3; scs++) begin
        for (int l = 0; l < 2; l++) begin
          x = base_desc(scs, 0, 0, short_rep[k], (scs == 2 ? 4 : 2) * short_cp[k]);
          x.l0 = l ? 2 : 0;
          x.nslot = (scs == 3) ? l : 0;
          place(x, 40000, 2);
          build(x);
        end
      end
    end

    // C0 at 30 kHz, l = 14, starting on the 0.5 ms instant
    x = base_desc(3, 0, 0, 1, 2480);
    x.nslot = 1;
    place(x, 40000, 2);
    build(x);

    // configuration 76, A3 at l = 0, 6, 14, 20
    for (int n = 0; n < 4; n++) begin
      x = base_desc(3, 0, 0, 6, 1728);
      place(x, 40000, 0);
      x.nt = n % 2;
      x.ndur = 6;
      x.nslot = n / 2;
      build(x);
    end
    plan_pos += 2 * SUBFRAME;

    // configuration 149 at 30 kHz, C0 at l = 14 to 26
    for (int n = 0; n < 7; n++) begin
      x = base_desc(3, 0, 0, 1, 2480);
      place(x, 40000, 0);
      x.nt = n;
      x.ndur = 2;
      x.nslot = 1;
      build(x);
    end
    plan_pos += 2 * SUBFRAME;

    // A2 at 15 kHz, l = 4, the repetitions cross the 0.5 ms instant
    x = base_desc(2, 0, 0, 4, 2304);
    x.l0 = 4;
    place(x, 40000, 2);
    build(x);

    // B4 at l = 0 for both spacings
    for (int scs = 2; scs <= 3; scs++) begin
      x = base_desc(scs, 0, 0, 12, (scs == 2 ? 4 : 2) * 936);
      place(x, 40000, 2);
      build(x);
    end
    wait_idle();

    // every invalid and region variant
    for (int m = 1; m <= N_MUTATIONS; m++) begin
      x = base_desc(m == 24 ? 2 : 3, 0, 0, 2, 576);
      x.nroot = 3;
      x.npre = 5;
      place(x, 40000, 2);
      build(x, m);
    end
    wait_idle();

    // late: arm in the past, a frame 512 or more behind, counter not locked
    x = base_desc(3, 0, 0, 2, 576);
    x.sfn = int'(((labelled_now() - 2 * SUBFRAME) / FRAME) % 1024);
    x.subframe = int'(((labelled_now() - 2 * SUBFRAME) % FRAME) / SUBFRAME);
    build(x);
    x = base_desc(3, 0, 0, 2, 576);
    x.sfn = int'((labelled_now() / FRAME + 600) % 1024);
    build(x);
    wait_idle();
    tm_locked <= 1'b0;
    x = base_desc(3, 0, 0, 2, 576);
    place(x, 40000, 2);
    build(x);
    wait_idle();
    tm_locked <= 1'b1;

    // order: an occasion that overlaps the previous one
    x = base_desc(3, 0, 0, 2, 576);
    place(x, 40000, 0);
    build(x);
    x.l0 = 1;
    build(x);
    plan_pos += 2 * SUBFRAME;
    wait_idle();

    // budget cases: accepted targets and rejected cases, 8 streams
    x = base_desc(3, 0, 0, 2, 576);
    x.fdm_log2 = 3;
    x.smask = 8'hff;
    x.nroot = 4;
    x.npre = 64;
    place(x, 40000, 4);
    budget_index[0] = n_built;
    build(x);
    x = base_desc(0, 2, 0, 1, 4 * 3168);
    x.smask = 8'hff;
    x.nroot = 8;
    x.npre = 64;
    place(x, 40000, 4);
    budget_index[1] = n_built;
    build(x);
    x = base_desc(3, 1, 1, 2, 576);
    x.fdm_log2 = 2;
    x.smask = 8'hff;
    x.nroot = 4;
    x.npre = 16;
    place(x, 40000, 4);
    budget_index[2] = n_built;
    build(x);
    x = base_desc(2, 3, 1, 2, 4 * 288);
    x.fdm_log2 = 2;
    x.smask = 8'hff;
    x.nroot = 4;
    x.npre = 16;
    place(x, 40000, 4);
    budget_index[3] = n_built;
    build(x);
    wait_idle();
    check("short target accepted", reason_of[budget_index[0]], 0);
    check("format 0 target accepted", reason_of[budget_index[1]], 0);
    check("L 571 FDM 4 over budget", reason_of[budget_index[2]], 5);
    check("L 1151 FDM 4 over budget", reason_of[budget_index[3]], 5);

    // worked numbers: each bound is checked against the limit on both sides
    tok_ready_pct = 100;
    arm_ready_pct = 100;
    x = short_target();
    place(x, 40000, 4);
    worked_index[0] = n_built;
    build_last_root(x, 16, 0);
    wait_idle();
    limit_short = 22851;
    place(x, 40000, 4);
    worked_index[1] = n_built;
    build_last_root(x, 16, 0);
    wait_idle();
    limit_short = 24576;
    x = base_desc(0, 2, 0, 1, 4 * 3168);
    x.smask = 8'hff;
    x.nroot = 8;
    x.npre = 64;
    place(x, 40000, 4);
    worked_index[2] = n_built;
    build_last_root(x, 8, 0);
    wait_idle();
    limit_long = 27115;
    place(x, 40000, 4);
    worked_index[3] = n_built;
    build_last_root(x, 8, 0);
    wait_idle();
    limit_long = 73728;
    for (int k = 0; k < 2; k++) begin
      x = (k == 0) ? base_desc(3, 1, 1, 2, 576) : base_desc(2, 3, 1, 2, 4 * 288);
      x.fdm_log2 = 2;
      x.smask = 8'hff;
      x.nroot = 4;
      x.npre = 64;
      place(x, 40000, 4);
      worked_index[4+2*k] = n_built;
      build_last_root(x, 16, 0);
      wait_idle();
      limit_short = (k == 0) ? 40580 : 76164;
      place(x, 40000, 4);
      worked_index[5+2*k] = n_built;
      build_last_root(x, 16, 0);
      wait_idle();
      limit_short = 24576;
    end
    check("short target accepted", reason_of[worked_index[0]], 0);
    check("short target bound", bound_seen[worked_index[0]], 22852);
    check("short target one below its bound", reason_of[worked_index[1]], 5);
    check("format 0 target accepted", reason_of[worked_index[2]], 0);
    check("format 0 target bound", bound_seen[worked_index[2]], 27116);
    check("format 0 target one below its bound", reason_of[worked_index[3]], 5);
    check("L 571 FDM 4 over budget", reason_of[worked_index[4]], 5);
    check("L 571 FDM 4 on its bound", reason_of[worked_index[5]], 0);
    check("L 571 FDM 4 bound", bound_seen[worked_index[5]], 40580);
    check("L 1151 FDM 4 over budget", reason_of[worked_index[6]], 5);
    check("L 1151 FDM 4 on its bound", reason_of[worked_index[7]], 0);
    check("L 1151 FDM 4 bound", bound_seen[worked_index[7]], 76164);

    // cancellation bounds for K = 1 to 4, each also run with the limit at its
    // bound and one below, and K above 4 invalid
    for (int k = 1; k <= 4; k++) begin
      for (int m = 0; m < 5; m++) begin
        int d;
        bit long_mode;
        x = sic_desc(m);
        x.k = k;
        long_mode = (x.scs <= 1);
        place(x, 40000, 4);
        d = n_built;
        sic_index[k][m] = d;
        build_last_root(x, sic_last(m), 0);
        wait_idle();
        $display("cancellation bound K %0d case %0d: %0d (reason %0d)", k, m, reference_bound[d],
                 reason_of[d]);
        for (int side = 0; side < 2; side++) begin
          int e;
          if (long_mode) limit_long = int'(reference_bound[d]) - 1 + side;
          else limit_short = int'(reference_bound[d]) - 1 + side;
          place(x, 40000, 4);
          e = n_built;
          build_last_root(x, sic_last(m), 0);
          // the same tables, so that only the limit differs
          for (int i = 16; i < 176; i++) dmem[e][i] = dmem[d][i];
          wait_idle();
          check($sformatf("K %0d case %0d repeat bound", k, m), reference_bound[e],
                reference_bound[d]);
          check($sformatf("K %0d case %0d limit %0d", k, m, side), reason_of[e], side ? 0 : 5);
          if (side)
            check($sformatf("K %0d case %0d bound", k, m), bound_seen[e], reference_bound[d]);
        end
        limit_short = 24576;
        limit_long = 73728;
      end
      check("format 0 target with cancellation accepted", reason_of[sic_index[k][0]], 0);
      check("L 139 FDM 2 with cancellation accepted", reason_of[sic_index[k][1]], 0);
    end
    for (int k = 5; k <= 7; k++) begin
      x = short_target();
      x.k = k;
      place(x, 40000, 4);
      build(x);
      wait_idle();
      check($sformatf("K %0d invalid", k), reason_of[n_built-1], 1);
    end

    // store halves after a reset: one-half occasions alternate, a two-half
    // occasion takes both and restarts the sequence, a rejected descriptor
    // changes nothing, and a reset or soft reset restarts at half 0
    begin
      int steps[18] = '{-1, 0, 0, 1, 0, 0, 3, 0, 2, 0, -1, 0, 0, -2, 0, 1, 2, 0};
      int expect_half;
      expect_half = 0;
      for (int n = 0; n < 18; n++) begin
        int d;
        if (steps[n] < 0) begin
          unit_reset(steps[n] == -2);
          expect_half = 0;
          continue;
        end
        case (steps[n])
          1: begin
            x = base_desc(2, 3, 1, 2, 4 * 288);
            x.fdm_log2 = 2;
          end
          2: begin
            x = base_desc(0, 2, 0, 1, 4 * 3168);
            x.fdm_log2 = 3;
          end
          default: x = base_desc(3, 0, 0, 2, 576);
        endcase
        if (steps[n] == 3) x.k = 5;
        place(x, 40000, 4);
        d = n_built;
        build(x);
        wait_idle();
        if (steps[n] == 3) begin
          check($sformatf("half step %0d rejected", n), reason_of[d], 1);
          continue;
        end
        check($sformatf("half step %0d accepted", n), reason_of[d], 0);
        check($sformatf("half step %0d double", n), double_of[d], takes_both(x));
        check($sformatf("half step %0d half", n), half_of[d], takes_both(x) ? 0 : expect_half);
        expect_half = takes_both(x) ? 0 : 1 - expect_half;
      end
    end

    // back-to-back two-symbol occasions at 30 kHz with K = 4 and the limit
    // raised: the correlator falls behind, and an occasion whose half is
    // released after E + N/4 is rejected while the others pass
    limit_short = 20'hfffff;
    sic_late_seen = 0;
    sic_accept_seen = 0;
    row_start = n_built;
    for (int n = 0; n < 14; n++) begin
      x = short_target();
      x.k = 4;
      place(x, 40000, 0);
      x.l0 = (2 * n) % 14;
      x.nslot = (2 * n) / 14;
      build(x);
    end
    plan_pos += 2 * SUBFRAME;
    wait_idle();
    for (int d = row_start; d < n_built; d++) begin
      check($sformatf("back-to-back %0d under the raised limit", d - row_start), over_limit_of[d],
            0);
      check($sformatf("back-to-back %0d verdict", d - row_start), reason_of[d],
            half_late_of[d] ? 5 : 0);
      if (half_late_of[d]) sic_late_seen++;
      else sic_accept_seen++;
      $display("back-to-back %0d: half %0d, correlator end E + %0d, reason %0d", d - row_start,
               half_of[d], corr_end_of[d], reason_of[d]);
    end
    if (sic_late_seen == 0 || sic_accept_seen == 0)
      fail("back-to-back case without a late half or an accept");
    compares++;
    limit_short = 24576;
    tok_ready_pct = 80;
    arm_ready_pct = 80;

    // 1, 16 and 64 preambles on the last root with 0 to 2 alias windows,
    // each three clocks a window away from the short target
    for (int n = 0; n < 3; n++) begin
      for (int nalias = 0; nalias < 3; nalias++) begin
        int on_last;
        on_last = (n == 0) ? 1 : (n == 1) ? 16 : 64;
        x = short_target();
        place(x, 40000, 4);
        last_index[n][nalias] = n_built;
        build_last_root(x, on_last, nalias);
      end
    end
    // no preamble on the last root, and a single root that is the last one
    x = short_target();
    x.npre = 48;
    place(x, 40000, 4);
    empty_index = n_built;
    build_last_root(x, 0, 0);
    x = short_target();
    x.nroot = 1;
    place(x, 40000, 4);
    single_index = n_built;
    build_last_root(x, 64, 1);

    // 192 windows on a single root, and 180 on root 0 of two with 4 on the last
    x = short_target();
    x.nroot = 1;
    place(x, 40000, 4);
    heavy_index[0] = n_built;
    build_last_root(x, 64, 2);
    x = short_target();
    x.nroot = 2;
    place(x, 40000, 4);
    heavy_index[1] = n_built;
    build_last_root(x, 4, 0);
    for (int p = 0; p < 60; p++) dmem[heavy_index[1]][49+2*p][1:0] = 2'd2;
    wait_idle();
    for (int n = 0; n < 3; n++) begin
      for (int nalias = 0; nalias < 3; nalias++) begin
        int d;
        int windows;
        int most;
        int excess;
        int start;
        int bound;
        d = last_index[n][nalias];
        windows = ((n == 0) ? 1 : (n == 1) ? 16 : 64) * (1 + nalias);
        most = most_windows(d);
        excess = (most + 12 > 64) ? most + 12 - 64 : 0;
        start = (most + 24 > 64) ? most + 24 - 64 : 0;
        bound = 22852 + 3 * ((excess > 0 ? most : windows) - 16) + 31 * excess + start;
        check($sformatf("W_L of descriptor %0d", d), windows_of[d], windows);
        check($sformatf("W_max of descriptor %0d", d), most_of[d], most);
        check($sformatf("W_L %0d verdict", windows), reason_of[d], bound > 24576 ? 5 : 0);
        if (bound <= 24576) check($sformatf("W_L %0d bound", windows), bound_seen[d], bound);
      end
    end
    check("W_L without last-root preambles", windows_of[empty_index], 0);
    check("bound without last-root preambles", bound_seen[empty_index], 22852 - 3 * 16);
    check("W_L of a single root", windows_of[single_index], 128);
    check("single root accepted", reason_of[single_index], 0);
    check("single root bound", bound_seen[single_index], 10916 + 7 * 76 + 88);
    check("W_max of a single root", most_of[single_index], 128);
    check("192 windows accepted", reason_of[heavy_index[0]], 0);
    check("192 windows W_max", most_of[heavy_index[0]], 192);
    check("192 windows bound", bound_seen[heavy_index[0]], 12240);
    check("heavy first root accepted", reason_of[heavy_index[1]], 0);
    check("heavy first root W_L", windows_of[heavy_index[1]], 4);
    check("heavy first root W_max", most_of[heavy_index[1]], 180);
    check("heavy first root bound", bound_seen[heavy_index[1]], 17148);

    // size change right after an 8,192-point occasion, alone, after a rejected
    // descriptor, across a time jump and across a reset
    // the second occasion (L 139 at 30 kHz, l = 25) gets a timing offset of 48
    // samples, which puts its arm point exactly on the order limit
    tok_ready_pct = 100;
    arm_ready_pct = 100;
    for (int variant = 0; variant < 4; variant++) begin
      desc_t first;
      first = base_desc(0, 2, 0, 1, 4 * 3168);
      first.smask = 8'hff;
      place(first, 40000, 4);
      size_index[variant][0] = n_built;
      build_last_root(first, 1, 0);
      wait_idle();
      x = base_desc(3, 0, 0, 1, 2480);
      x.smask = 8'hff;
      x.sfn = first.sfn;
      x.subframe = first.subframe;
      x.l0 = 11;
      x.nslot = 1;
      case (variant)
        1: begin
          build(first, 5);
          wait_idle();
        end
        2: begin
          time_jump(FRAME);
          repeat (4) @(posedge clk);
          x.sfn = (first.sfn + 1) % 1024;
          plan_pos += FRAME;
        end
        3: begin
          rst_n <= 1'b0;
          repeat (5) @(posedge clk);
          adm_ref_reset();
          rst_n <= 1'b1;
          repeat (5) @(posedge clk);
        end
        default: ;
      endcase
      toffset = 48;
      size_index[variant][1] = n_built;
      build_last_root(x, 1, 0);
      wait_idle();
      toffset = 0;
    end
    for (int variant = 0; variant < 4; variant++) begin
      int d0;
      int d1;
      d0 = size_index[variant][0];
      d1 = size_index[variant][1];
      check($sformatf("size change %0d first accepted", variant), reason_of[d0], 0);
      check($sformatf("size change %0d second accepted", variant), reason_of[d1], 0);
      check($sformatf("size change %0d spacing", variant), last_of[d1] - last_of[d0], 5376);
      // at this spacing the drain of the long occasion ends before E + T_FE,
      // so a reset that empties the schedule leaves the bound as it is
      check($sformatf("size change %0d bound", variant), bound_seen[d1], 9723);
    end
    tok_ready_pct = 80;
    arm_ready_pct = 80;

    // a time jump while the decision waits for the token queue keeps the count
    x = short_target();
    place(x, 40000, 4);
    jump_index = n_built;
    tok_ready_pct = 0;
    build_last_root(x, 64, 0);
    while (n_sent < n_built) @(posedge clk);
    repeat (60) @(posedge clk);
    check("held before the jump", n_done, n_built - 1);
    time_jump(-FRAME);
    repeat (30) @(posedge clk);
    tok_ready_pct = 100;
    wait_idle();
    check("accepted after a jump in the decision", reason_of[jump_index], 0);
    // 64 windows on the last root is 12 over M/4 - 12 on 31 passes and 24 over M/4 - 24
    // on the first
    check("bound after a jump in the decision", bound_seen[jump_index],
          22852 + 3 * 48 + 31 * 12 + 24);
    tok_ready_pct = 80;
    arm_ready_pct = 80;

    // time jump: the labels move, and an occasion at the same count as the
    // previous one passes because that one was cancelled before it armed
    x = base_desc(3, 0, 0, 2, 576);
    place(x, 40000, 0);
    build(x);
    wait_idle();
    @(posedge clk);
    time_jump(3 * FRAME + 7 * SUBFRAME);
    repeat (4) @(posedge clk);
    plan_pos += 3 * FRAME + 7 * SUBFRAME;
    x.sfn = int'((plan_pos / FRAME) % 1024);
    x.subframe = int'((plan_pos % FRAME) / SUBFRAME);
    build(x);
    wait_idle();
    check("same count accepted after the jump", reason_of[n_built-1], 0);
    plan_pos += 4 * SUBFRAME;

    // the same with a long occasion and then a short one: the short one starts
    // long before the cancelled occasion's transform drains, which sets A
    limit_short = 1000000;
    x = base_desc(0, 2, 0, 1, 4 * 3168);
    x.smask = 8'hff;
    place(x, 40000, 0);
    build(x);
    wait_idle();
    @(posedge clk);
    time_jump(3 * FRAME + 7 * SUBFRAME);
    repeat (4) @(posedge clk);
    plan_pos += 3 * FRAME + 7 * SUBFRAME;
    x = base_desc(3, 0, 0, 1, 2480);
    x.smask = 8'hff;
    x.sfn = int'((plan_pos / FRAME) % 1024);
    x.subframe = int'((plan_pos % FRAME) / SUBFRAME);
    drain_index = n_built;
    build(x);
    wait_idle();
    check("short occasion after a cancelled long one accepted", reason_of[drain_index], 0);
    check("short occasion after a cancelled long one waits for the drain",
          drain_of[drain_index], 1);
    plan_pos += 4 * SUBFRAME;
    limit_short = 24576;

    // time jump while a long occasion is armed and a later one is not: the
    // reference becomes the end of the armed one, not of the cancelled one
    tok_ready_pct = 100;
    arm_ready_pct = 100;
    limit_short = 1000000;
    @(negedge clk);
    if (plan_pos - label_off > count) count = plan_pos - label_off;
    repeat (40) @(posedge clk);
    x = base_desc(0, 2, 0, 1, 4 * 3168);
    place(x, 40000, 2);
    armed_index = n_built;
    build(x);
    x = base_desc(3, 0, 0, 1, 2480);
    place(x, 0, 0);
    build(x);
    wait_idle();
    check("armed occasion accepted", reason_of[armed_index], 0);
    check("cancelled occasion accepted", reason_of[armed_index+1], 0);
    while (count < arm_of[armed_index] + 100) @(posedge clk);
    check("occasion armed before the jump", last_fired, arm_of[armed_index]);
    time_jump(5 * FRAME + 3 * SUBFRAME);
    repeat (8) @(posedge clk);
    check("later occasion cancelled by the jump", last_cancelled, arm_of[armed_index+1]);
    check("arm queue drained", arm_queue.size(), 0);
    plan_pos = labelled_now();
    for (int k = 0; k < 2; k++) begin
      longint target;
      longint arm0;
      // last sample inside the armed window, then the first one after it
      target = end_of[armed_index] - 1 + k;
      x = base_desc(3, 0, 0, 1, 2480);
      x.sfn = int'(((target + label_off + 256) / FRAME) % 1024);
      x.subframe = int'(((target + label_off + 256) % FRAME) / SUBFRAME);
      order_index[k] = n_built;
      build(x);
      for (int i = 0; i < 176; i++) adm_ref_word(i, dmem[order_index[k]][i]);
      arm0 = adm_ref_place(int'(count), tm_sfn, tm_fsample, 0);
      toffset = int'((target - arm0) & 64'hffffffff);
      wait_idle();
      toffset = 0;
      check($sformatf("order case %0d arm point", k), arm_of[order_index[k]],
            target & 64'hffffffff);
    end
    check("arm point inside the armed window", reason_of[order_index[0]], 4);
    check("arm point at the end of the armed window", reason_of[order_index[1]], 0);
    plan_pos = labelled_now() + 4 * SUBFRAME;

    // an idle period of more than 2^31 samples leaves a passed reference,
    // which must not reject the next occasion
    x = base_desc(3, 0, 0, 1, 2480);
    place(x, 40000, 0);
    build(x);
    wait_idle();
    check("occasion before the idle period", reason_of[n_built-1], 0);
    @(negedge clk);
    count_step = 64'h10000000;
    for (int k = 0; k < 10; k++) begin
      repeat (4) @(posedge clk);
      adm_ref_advance(int'(count));
    end
    @(negedge clk);
    count_step = 1;
    repeat (8) @(posedge clk);
    adm_ref_advance(int'(count));
    limit_short = 24576;
    x = base_desc(3, 0, 0, 1, 2480);
    plan_pos = 0;
    place(x, 40000, 0);
    build(x);
    wait_idle();
    check("occasion after the idle period", reason_of[n_built-1], 0);
    plan_pos = labelled_now() + 4 * SUBFRAME;
    tok_ready_pct = 80;
    arm_ready_pct = 80;

    // random mix with back pressure and offsets
    toffset = -3000;
    for (int n = 0; n < 150; n++) begin
      int scs;
      scs = $urandom_range(0, 3);
      tok_ready_pct = $urandom_range(20, 100);
      arm_ready_pct = $urandom_range(20, 100);
      if (scs <= 1) begin
        x = base_desc(
            scs,
            2,
            scs == 1 ? $urandom_range(
                0, 1
            ) : 0,
            $urandom_range(
                1, 4
            ),
            4 * long_cp[$urandom_range(
                0, 3)]
        );
      end else begin
        int k;
        int lcode;
        k = $urandom_range(0, 8);
        lcode = (scs == 2) ? ($urandom_range(0, 1) ? 3 : 0) : $urandom_range(0, 1);
        x = base_desc(
            scs,
            lcode,
            lcode != 0 ? $urandom_range(
                0, 1
            ) : 0,
            short_rep[k],
            (scs == 2 ? 4 : 2) * short_cp[k]
        );
        x.l0 = $urandom_range(0, 3);
      end
      x.fdm_log2 = $urandom_range(0, (x.lcode == 0) ? 3 : 1);
      x.smask = $urandom_range(1, 255);
      x.nroot = $urandom_range(1, 8);
      x.npre = $urandom_range(1, 64);
      x.bin0 = -(seq_len(x.lcode) / 2);
      place(x, $urandom_range(1000, 200000), $urandom_range(0, 3));
      build(x, ($urandom_range(0, 9) == 0) ? $urandom_range(1, N_MUTATIONS) : 0);
      if (n % 20 == 0) wait_idle();
    end
    wait_idle();
    // the last random occasion may be a long format still inside its order
    // window, which would turn the directed rows below into ORDER rejects
    plan_pos += 4 * SUBFRAME;

    // adjacent occasions and occasions sharing one bin, every FDM and L
    toffset = 0;
    tok_ready_pct = 80;
    arm_ready_pct = 80;
    for (int fdm = 0; fdm <= 3; fdm++) begin
      for (int lcode = 0; lcode < 4; lcode++) begin
        int gaps  [8];
        int index;
        x = mode_of(lcode);
        x.fdm_log2 = fdm;
        for (int k = 0; k < 8; k++) gaps[k] = 0;
        place(x, 40000, x.scs <= 1 ? 5 : 2);
        index = n_built;
        build_row(x, gaps);
        wait_idle();
        check($sformatf("adjacent FDM %0d L %0d", 1 << fdm, seq_len(lcode)), reason_of[index],
              row_fits(x) ? 0 : 2);
        if (fdm == 0) continue;
        gaps[$urandom_range(1, (1<<fdm)-1)] = -1;
        place(x, 40000, x.scs <= 1 ? 5 : 2);
        index = n_built;
        build_row(x, gaps);
        wait_idle();
        check($sformatf("one-bin overlap FDM %0d L %0d", 1 << fdm, seq_len(lcode)),
              reason_of[index], 1);
      end
    end

    // rows with small gaps, one-bin overlaps and coinciding occasions
    row_start = n_built;
    for (int n = 0; n < 60; n++) begin
      int gaps [8];
      int pick;
      x = mode_of($urandom_range(0, 3));
      x.fdm_log2 = $urandom_range(1, 3);
      for (int k = 0; k < 8; k++) begin
        pick = $urandom_range(0, 9);
        case (pick)
          0: gaps[k] = -1;
          1: gaps[k] = -seq_len(x.lcode);
          2: gaps[k] = -$urandom_range(1, seq_len(x.lcode));
          3, 4: gaps[k] = 1;
          default: gaps[k] = 0;
        endcase
      end
      place(x, 40000, x.scs <= 1 ? 5 : 2);
      build_row(x, gaps);
      if (n % 10 == 0) wait_idle();
    end
    wait_idle();
    for (int d = row_start; d < n_built; d++) row_seen[reason_of[d]]++;
    $display("rows: none %0d invalid %0d region %0d other %0d", row_seen[0], row_seen[1],
             row_seen[2], row_seen[3] + row_seen[4] + row_seen[5]);
    if (row_seen[0] == 0 || row_seen[1] == 0) fail("rows without an accept or an invalid");
    compares++;

    // sequence starts whose low 20 bits borrow from or carry into the high bits
    for (int n = 0; n < 40; n++) begin
      if (n % 20 == 0) begin
        wait_idle();
        toffset = (n == 0) ? -131072 : 131071;
      end
      x = base_desc(3, 0, 0, 2, 576);
      place(x, 200000, 1);
      build(x);
    end
    wait_idle();
    toffset = 0;
    $display("sequence starts: %0d borrows %0d carries", borrow_seen, carry_seen);
    if (borrow_seen == 0 || carry_seen == 0) fail("no borrow or no carry into the high start bits");
    compares++;

    // a descriptor that turns late while its token waits stays late after
    // the count has run on for 2^31 samples and the sign of its arm test
    // has turned back
    x = base_desc(3, 0, 0, 2, 576);
    place(x, 40000, 0);
    wrap_late_from = plan_pos - label_off + 2 * SUBFRAME;
    wrap_index = n_built;
    tok_ready_pct = 0;
    build(x);
    while (n_sent < n_built) @(posedge clk);
    repeat (200) @(posedge clk);
    check("on time before the wait", longint'(n_done), longint'(wrap_index));
    @(negedge clk);
    count_step = 64'h10000;
    while (count < wrap_late_from) @(posedge clk);
    @(negedge clk);
    late_ref_count = count;
    late_ref_index = wrap_index;
    count_step = 64'h1000000;
    while (count < late_ref_count + 64'h80000000 + 64'h2000000) begin
      repeat (4) @(posedge clk);
      adm_ref_advance(int'(count));
    end
    @(negedge clk);
    count_step = 1;
    tok_ready_pct = 100;
    wait_idle();
    check("late after a wait past the sign of the count", reason_of[wrap_index], 3);
    tok_ready_pct = 80;

    // coverage of the scenario
    $display("size changes that set the transform start: %0d", drain_seen);
    if (drain_seen == 0) fail("no size change set the transform start");
    compares++;
    $display("reasons: none %0d invalid %0d region %0d late %0d order %0d budget %0d",
             reason_seen[0], reason_seen[1], reason_seen[2], reason_seen[3], reason_seen[4],
             reason_seen[5]);
    for (int r = 0; r <= 5; r++) begin
      if (reason_seen[r] == 0) fail($sformatf("reason %0d never seen", r));
    end
    if (n_done != n_built) fail("not every descriptor produced a token");
    compares++;
    $display("table runs: root %0d flushed %0d even, preamble %0d flushed %0d even", rt_flushes,
             rt_even_runs, pt_flushes, pt_even_runs);
    if (rt_flushes == 0 || rt_even_runs == 0 || pt_flushes == 0 || pt_even_runs == 0)
      fail("table runs of odd and even length not both seen");
    compares++;

    if (errors == 0 && compares > 0) $display("TEST PASSED (%0d comparisons, %0d cycles)", compares, cycle);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog at cycle %0d, %0d of %0d descriptors done", cycle, n_done, n_built);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
  end

endmodule
