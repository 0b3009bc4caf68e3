`timescale 1ns / 1ps
`include "ipr_defs.vh"

// MODE 0: mixed traffic with a slow ring and soft stops, 1: result bursts that overrun the buffer
module tb_report_writer #(
    parameter int MODE = 0
);

  localparam int DW = `IPR_AXI_DW;
  localparam int NC = `IPR_NCTX;
  localparam int TKW = `IPR_TK_W;
  localparam int RBEATS = `IPR_REC_BEATS;
  localparam int CYCLES = 80000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  wire [3:0] awid;
  wire [39:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire [3:0] awqos;
  wire awvalid;
  logic awready;
  wire [DW-1:0] wdata;
  wire [DW/8-1:0] wstrb;
  wire wlast, wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  wire bready;

  logic [39:0] cfg_base;
  logic [3:0] cfg_size_log2;
  logic [15:0] cfg_cons;
  logic soft_stop;
  logic tok_valid;
  wire tok_ready;
  logic [TKW-1:0] tok_data;
  logic dr_valid, dr_detect, dr_cancel, dr_fo_valid, dr_occ_done;
  logic [3:0] dr_tag, dr_fo_tag, dr_occ_tag;
  logic [2:0] dr_fo, dr_fo_index;
  logic [ 5:0] dr_pre;
  logic [23:0] dr_delay;
  logic [31:0] dr_power, dr_noise, dr_noise1;
  logic [7:0] dr_exp, dr_exp1;
  logic [NC-1:0] st_ctx_done, st_ctx_bad;
  logic [NC*4-1:0] st_ctx_reason;
  wire rel_valid;
  wire [3:0] rel_tag;
  wire [15:0] st_prod;
  wire st_wait, ev_record, ev_write_err, ev_drop, axi_idle;

  ipr_report_writer dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .cfg_base     (cfg_base),
      .cfg_size_log2(cfg_size_log2),
      .cfg_cons     (cfg_cons),
      .soft_stop    (soft_stop),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_ready),
      .tok_data     (tok_data),
      .dr_valid     (dr_valid),
      .dr_tag       (dr_tag),
      .dr_fo        (dr_fo),
      .dr_pre       (dr_pre),
      .dr_detect    (dr_detect),
      .dr_delay     (dr_delay),
      .dr_power     (dr_power),
      .dr_cancel    (dr_cancel),
      .dr_fo_valid  (dr_fo_valid),
      .dr_fo_tag    (dr_fo_tag),
      .dr_fo_index  (dr_fo_index),
      .dr_noise     (dr_noise),
      .dr_exp       (dr_exp),
      .dr_noise1    (dr_noise1),
      .dr_exp1      (dr_exp1),
      .st_ctx_done  (st_ctx_done),
      .st_ctx_bad   (st_ctx_bad),
      .st_ctx_reason(st_ctx_reason),
      .rel_valid    (rel_valid),
      .rel_tag      (rel_tag),
      .st_prod      (st_prod),
      .st_wait      (st_wait),
      .ev_record    (ev_record),
      .ev_write_err (ev_write_err),
      .ev_drop      (ev_drop),
      .axi_idle     (axi_idle)
  );

  int unsigned checks = 0, errors = 0;
  int unsigned
      n_records = 0,
      n_drops = 0,
      n_werr = 0,
      n_bad = 0,
      n_cancel = 0,
      n_reject = 0,
      n_stop = 0,
      n_wait = 0;

  task automatic check(input string what, input logic [127:0] got, input logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0h, expected %0h at %0t", what, got, want, $time);
    end
  endtask

  // occasions in token order
  typedef struct {
    logic [TKW-1:0] tok;
    logic [3:0] tag;
    logic accept;
    int nfo;
    int npre;
    logic cancel;
    logic bad;
    logic [3:0] bad_reason;
    logic dropped;
    logic [63:0] entry[8][64];
    logic [31:0] noise[8];
    logic [7:0] exp[8];
    logic [31:0] noise1[8];
    logic [7:0] exp1[8];
    int ndet[8];
    int acked;
    logic released;
  } occ_t;

  occ_t occ[int];
  int n_occ;
  int tok_next;  // next occasion whose token is offered
  int det_next;  // next occasion for the detector
  int rec_occ[$];  // record order: occasion and frequency occasion
  int rec_fo[$];

  // context table as seen by the writer
  logic [NC-1:0] busy;
  int tag_occ[NC];

  function automatic logic [TKW-1:0] make_token(input logic [3:0] tag, input logic accept,
                                                input logic [3:0] reason, input logic [1:0] fdm);
    logic [TKW-1:0] t;
    t = '0;
    t[`IPR_TK_TAG] = tag;
    t[`IPR_TK_ACCEPT] = accept;
    t[`IPR_TK_REASON] = accept ? 4'd0 : reason;
    t[`IPR_TK_FDM_LOG2] = fdm;
    t[`IPR_TK_SFN] = 10'($urandom);
    t[`IPR_TK_SUBFRAME] = 4'($urandom_range(0, 9));
    t[`IPR_TK_NSLOT] = 1'($urandom);
    t[`IPR_TK_LSYM] = 5'($urandom_range(0, 27));
    t[`IPR_TK_NT] = 3'($urandom_range(0, 6));
    t[`IPR_TK_COOKIE] = 16'($urandom);
    t[`IPR_TK_DINDEX] = 16'($urandom);
    t[`IPR_TK_SMASK] = 8'($urandom_range(1, 255));
    return t;
  endfunction

  // new occasion, accepted ones take the lowest free tag
  task automatic new_occasion();
    occ_t o;
    int tag;
    logic [1:0] fdm;
    bit sic;
    tag = -1;
    sic = $urandom_range(0, 1);
    for (int k = NC - 1; k >= 0; k--) if (!busy[k]) tag = k;
    o.accept = (tag >= 0) && ($urandom_range(0, 4) != 0);
    fdm = (MODE == 1) ? 2'($urandom_range(2, 3)) : 2'($urandom_range(0, 3));
    o.nfo = 1 << fdm;
    o.npre = (MODE == 1) ? $urandom_range(1, 6) : $urandom_range(1, 64);
    o.tag = o.accept ? 4'(tag) : 4'($urandom);
    o.tok = make_token(o.tag, o.accept, 4'($urandom_range(1, 5)), fdm);
    o.cancel = o.accept && ($urandom_range(0, 9) == 0);
    o.bad = 0;
    o.bad_reason = 0;
    o.dropped = 0;
    o.acked = 0;
    o.released = 0;
    for (int f = 0; f < o.nfo; f++) begin
      o.ndet[f]  = 0;
      o.noise[f] = $urandom;
      o.exp[f]   = 8'($urandom);
      // an occasion with cancellation carries the first search's noise and
      // exponent and marks some detections as cancelled
      o.noise1[f] = sic ? $urandom : 32'd0;
      o.exp1[f] = sic ? 8'($urandom) : 8'd0;
      for (int p = 0; p < o.npre; p++) begin
        logic det;
        logic cancelled;
        det = $urandom_range(0, 2) == 0;
        cancelled = sic && ($urandom_range(0, 2) == 0);
        o.entry[f][p] = det ? {$urandom, 24'($urandom), 6'd0, cancelled, 1'b1} : 64'd0;
        o.ndet[f] += det;
      end
    end
    if (o.accept) begin
      for (int k = 0; k < rec_occ.size(); k++) begin
        if (occ[rec_occ[k]].accept && occ[rec_occ[k]].tag == tag && occ[rec_occ[k]].dropped) begin
          n_reuse++;
          break;
        end
      end
      busy[tag] = 1;
      tag_occ[tag] = n_occ;
    end else begin
      n_reject++;
    end
    occ[n_occ] = o;
    for (int f = 0; f < o.nfo; f++) begin
      rec_occ.push_back(n_occ);
      rec_fo.push_back(f);
    end
    n_occ++;
  endtask

  function automatic logic [DW-1:0] expected_beat(input int id, input int f, input int beat);
    occ_t o;
    logic err;
    logic [3:0] reason;
    logic [31:0] w[4];
    o   = occ[id];
    err = 1;
    if (!o.accept) reason = o.tok[`IPR_TK_REASON];
    else if (o.dropped) reason = `IPR_RR_DROPPED;
    else if (o.bad || o.cancel) reason = o.bad_reason;
    else begin
      err = 0;
      reason = 0;
    end
    if (beat == 0) begin
      w[0] = {
        9'd0,
        err ? 7'd0 : 7'(o.ndet[f]),
        2'd0,
        o.tok[`IPR_TK_FDM_LOG2],
        1'b0,
        3'(f),
        reason,
        err ? 4'd1 : 4'd0
      };
      w[1] = {o.tok[`IPR_TK_DINDEX], o.tok[`IPR_TK_COOKIE]};
      w[2] = {
        5'd0,
        o.tok[`IPR_TK_NT],
        3'd0,
        o.tok[`IPR_TK_LSYM],
        1'b0,
        o.tok[`IPR_TK_NSLOT],
        o.tok[`IPR_TK_SUBFRAME],
        o.tok[`IPR_TK_SFN]
      };
      w[3] = {24'd0, o.tok[`IPR_TK_SMASK]};
      return {w[3], w[2], w[1], w[0]};
    end
    if (beat == 1) return err ? '0 : {24'd0, o.exp1[f], o.noise1[f], 24'd0, o.exp[f], o.noise[f]};
    if (err) return '0;
    return {
      (2 * (beat - 2) + 1 < o.npre) ? o.entry[f][2*(beat-2)+1] : 64'd0,
      (2 * (beat - 2) < o.npre) ? o.entry[f][2*(beat-2)] : 64'd0
    };
  endfunction

  // write slave
  logic [39:0] aw_q[$];
  logic [DW-1:0] w_beats[$];
  int b_delay[$];
  logic b_err[$];
  int b_rec[$];
  int rec_issued;
  int rec_acked;
  int outstanding;

  // detector model
  int det_state;  // 0 idle, 1 results, 2 gap
  int det_fo, det_pre, det_gap;
  int   first_pipe[3];
  int   soft_left;
  int   cons_rate;
  logic draining;
  logic b_prev, b_prev_err;
  logic aw_seen;
  int   rec_launched;
  logic [15:0] used_prev, used_prev2;
  int unsigned n_reuse = 0;
  int unsigned n_first_noise = 0;
  int unsigned n_cancelled = 0;

  task automatic tb_reset();
    occ.delete();
    n_occ = 0;
    tok_next = 0;
    det_next = 0;
    rec_occ.delete();
    rec_fo.delete();
    busy = '0;
    aw_q.delete();
    w_beats.delete();
    b_delay.delete();
    b_err.delete();
    b_rec.delete();
    rec_issued = 0;
    rec_acked = 0;
    outstanding = 0;
    det_state = 0;
    first_pipe = '{-1, -1, -1};
    soft_left = 0;
    b_prev = 0;
    b_prev_err = 0;
    aw_seen = 0;
    rec_launched = 0;
    used_prev = 0;
    used_prev2 = 0;
  endtask

  logic [NC-1:0] done_m, bad_m;
  logic [3:0] reason_m[NC];

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_reset();
      tok_valid <= 0;
      dr_valid <= 0;
      dr_fo_valid <= 0;
      dr_occ_done <= 0;
      dr_cancel <= 0;
      dr_noise1 <= 0;
      dr_exp1 <= 0;
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      soft_stop <= 0;
      cfg_cons <= 0;
      done_m = '0;
      bad_m  = '0;
      st_ctx_done <= '0;
      st_ctx_bad <= '0;
      for (int k = 0; k < NC; k++) reason_m[k] = 0;
    end else begin

      // idle and counters from the previous edge
      if (axi_idle) check("axi idle, nothing outstanding", outstanding == 0 && !awvalid, 1'b1);
      check("producer index", st_prod, 16'(rec_acked));
      if (awvalid && !aw_seen) rec_launched++;
      aw_seen = awvalid && !awready;
      if (st_wait) begin
        n_wait++;
        check("wait only on a full ring", used_prev2 >= (17'd1 << cfg_size_log2), 1'b1);
      end
      used_prev2 = used_prev;
      used_prev  = 16'(rec_launched - cfg_cons);

      // drops, two cycles after the occasion's first result
      if (ev_drop) begin
        n_drops++;
        if (first_pipe[2] < 0) begin
          errors++;
          $error("drop without a first result");
        end else begin
          int need, held;
          occ[first_pipe[2]].dropped = 1;
          need = occ[first_pipe[2]].nfo;
          held = 0;
          for (int k = 0; k < rec_occ.size(); k++) begin
            occ_t o;
            o = occ[rec_occ[k]];
            if (o.accept && !o.dropped && rec_occ[k] < det_next) held++;
          end
          check("drop needs a full buffer", held + need > 16, 1'b1);
        end
      end
      first_pipe[2] = first_pipe[1];
      first_pipe[1] = first_pipe[0];
      first_pipe[0] = -1;

      // releases
      if (rel_valid) begin
        int id;
        id = tag_occ[rel_tag];
        check("release of a held context", busy[rel_tag], 1'b1);
        if (occ[id].dropped) check("early release after done", done_m[rel_tag], 1'b1);
        else check("release after every record", occ[id].acked, occ[id].nfo);
        occ[id].released = 1;
        busy[rel_tag] = 0;
        done_m[rel_tag] = 0;
        bad_m[rel_tag] = 0;
        reason_m[rel_tag] = 0;
      end

      // address channel
      if (awvalid && awready) begin
        check("awlen", awlen, 8'd33);
        check("awsize", awsize, 3'd4);
        check("awburst", awburst, 2'b01);
        check("awid", awid, 4'd0);
        check("awcache", awcache, 4'b0011);
        check("awprot", awprot, 3'd0);
        check("awlock", awlock, 1'b0);
        check("awaddr", awaddr, cfg_base + 40'((rec_issued & ((1 << cfg_size_log2) - 1)) * 1024));
        check("ring space", 16'(rec_issued - cfg_cons) < (17'd1 << cfg_size_log2), 1'b1);
        aw_q.push_back(awaddr);
        rec_issued++;
        outstanding++;
        check("two bursts at most", outstanding <= 2, 1'b1);
      end
      if (wvalid && wready) begin
        check("wstrb", wstrb, {(DW / 8) {1'b1}});
        check("wlast", wlast, w_beats.size() % RBEATS == RBEATS - 1);
        w_beats.push_back(wdata);
      end

      // a complete record is compared and answered
      if (aw_q.size() > 0 && w_beats.size() >= RBEATS) begin
        int id, f;
        void'(aw_q.pop_front());
        if (rec_occ.size() == 0) begin
          errors++;
          $error("record without an occasion");
          for (int b = 0; b < RBEATS; b++) void'(w_beats.pop_front());
        end else begin
          id = rec_occ.pop_front();
          f  = rec_fo.pop_front();
          for (int b = 0; b < RBEATS; b++) begin
            logic [DW-1:0] beat;
            beat = w_beats.pop_front();
            check($sformatf("occasion %0d fo %0d beat %0d", id, f, b), beat,
                  expected_beat(id, f, b));
            if (b == 1 && beat[127:64] != 0) n_first_noise++;
            if (b >= 2 && (beat[1] || beat[65])) n_cancelled++;
          end
          b_delay.push_back($urandom_range(0, 30));
          b_err.push_back($urandom_range(0, 19) == 0);
          b_rec.push_back(id);
        end
      end

      // write responses, in order, after a random delay
      check("ev_record", ev_record, b_prev);
      check("ev_write_err", ev_write_err, b_prev_err);
      b_prev = bvalid && bready;
      b_prev_err = bvalid && bready && bresp != 2'b00;
      if (bvalid && bready) begin
        int id;
        bvalid <= 0;
        id = b_rec.pop_front();
        void'(b_delay.pop_front());
        void'(b_err.pop_front());
        occ[id].acked++;
        rec_acked++;
        outstanding--;
        n_records++;
      end
      if ((!bvalid || bready) && b_delay.size() > 0) begin
        if (b_delay[0] > 0) b_delay[0]--;
        else begin
          bvalid <= 1;
          bresp  <= b_err[0] ? 2'b10 : 2'b00;
          if (b_err[0]) n_werr++;
        end
      end
      awready <= ($urandom_range(0, 2) != 0);
      wready  <= ($urandom_range(0, 4) != 0);

      // context done, bad and cancel marks
      if (dr_occ_done) done_m[dr_occ_tag] = 1;

      // tokens
      if (tok_valid && tok_ready) begin
        tok_valid <= 0;
        tok_next++;
      end
      if (!draining && n_occ == tok_next && $urandom_range(0, (MODE == 1) ? 20 : 60) == 0)
        new_occasion();
      if (n_occ > tok_next && !(tok_valid && !tok_ready)) begin
        tok_valid <= 1;
        tok_data  <= occ[tok_next].tok;
      end

      // detector: one occasion at a time, in token order
      dr_valid <= 0;
      dr_fo_valid <= 0;
      dr_occ_done <= 0;
      // payload of idle cycles is junk, so only the valid cycles may count
      dr_cancel <= 1'($urandom);
      dr_noise1 <= $urandom;
      dr_exp1 <= 8'($urandom);
      if (det_state == 0 && det_next < tok_next) begin
        if (!occ[det_next].accept) begin
          det_next++;
        end else if (occ[det_next].cancel) begin
          occ[det_next].bad_reason = ($urandom_range(0, 1) != 0) ? `IPR_RR_LATE : `IPR_RR_TIMEJUMP;
          done_m[occ[det_next].tag] = 1;
          bad_m[occ[det_next].tag] = 1;
          reason_m[occ[det_next].tag] = occ[det_next].bad_reason;
          n_cancel++;
          det_next++;
        end else if ($urandom_range(0, (MODE == 1) ? 2 : 30) == 0) begin
          det_state = 1;
          det_fo = 0;
          det_pre = 0;
          if ($urandom_range(0, 7) == 0) begin
            occ[det_next].bad = 1;
            occ[det_next].bad_reason = `IPR_RR_STREAM;
            bad_m[occ[det_next].tag] = 1;
            reason_m[occ[det_next].tag] = `IPR_RR_STREAM;
            n_bad++;
          end
        end
      end else if (det_state == 1) begin
        occ_t o;
        o = occ[det_next];
        if ($urandom_range(0, 3) != 0) begin
          if (det_pre < o.npre) begin
            dr_valid <= 1;
            dr_tag <= o.tag;
            dr_fo <= 3'(det_fo);
            dr_pre <= 6'(det_pre);
            dr_detect <= o.entry[det_fo][det_pre][0];
            dr_delay <= o.entry[det_fo][det_pre][0] ? o.entry[det_fo][det_pre][31:8] : 24'($urandom);
            dr_power <= o.entry[det_fo][det_pre][0] ? o.entry[det_fo][det_pre][63:32] : $urandom;
            dr_cancel <= o.entry[det_fo][det_pre][1];
            if (det_fo == 0 && det_pre == 0) first_pipe[0] = det_next;
            det_pre++;
          end else begin
            dr_fo_valid <= 1;
            dr_fo_tag <= o.tag;
            dr_fo_index <= 3'(det_fo);
            dr_noise <= o.noise[det_fo];
            dr_exp <= o.exp[det_fo];
            dr_noise1 <= o.noise1[det_fo];
            dr_exp1 <= o.exp1[det_fo];
            det_pre = 0;
            det_fo++;
            if (det_fo == o.nfo) begin
              dr_occ_done <= 1;
              dr_occ_tag  <= o.tag;
              det_next++;
              det_state = 0;
            end
          end
        end
      end

      // software consumer and soft stop
      if (cfg_cons != st_prod && $urandom_range(0, cons_rate) == 0) cfg_cons <= cfg_cons + 1;
      if (soft_left > 0) begin
        soft_left--;
        if (soft_left == 0) soft_stop <= 0;
      end else if (MODE == 0 && $urandom_range(0, 4999) == 0) begin
        soft_stop <= 1;
        soft_left = $urandom_range(100, 600);
        n_stop++;
      end

      st_ctx_done <= done_m;
      st_ctx_bad  <= bad_m;
      for (int k = 0; k < NC; k++) st_ctx_reason[4*k+:4] <= reason_m[k];
    end
  end

  // no burst starts in the cycle after soft stop was seen
  logic awvalid_prev, soft_prev;
  always @(posedge clk) begin
    awvalid_prev <= awvalid && rst_n;
    soft_prev <= soft_stop && rst_n;
    if (rst_n && soft_prev && awvalid && !awvalid_prev) begin
      errors++;
      $error("burst started during soft stop");
    end
  end

  // first cycle after reset: a token is already offered
  int   first_tok = 0;
  logic rst_n_prev = 1'b0;
  always @(posedge clk) rst_n_prev <= rst_n;
  always @(negedge clk) begin
    if (rst_n && !rst_n_prev) begin
      new_occasion();
      tok_valid = 1;
      tok_data  = occ[0].tok;
      first_tok++;
    end
  end

  initial begin
    cfg_base = {8'h34, 22'($urandom), 10'd0};
    cfg_size_log2 = (MODE == 1) ? 4'd6 : 4'd2;
    cons_rate = (MODE == 1) ? 0 : 40;
    st_ctx_done = '0;
    st_ctx_bad = '0;
    st_ctx_reason = '0;
    draining = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    while (!(wvalid && outstanding > 0)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    cfg_size_log2 <= (MODE == 1) ? 4'd3 : 4'd1;
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    cons_rate = 0;
    draining  = 1;
    soft_stop <= 0;
    repeat (20000) @(posedge clk);
    check("records left", rec_occ.size(), 0);
    check("contexts left", busy, '0);
    $display(
        "records: %0d, drops: %0d, write errors: %0d, stream bad: %0d, cancels: %0d, rejects: %0d",
        n_records, n_drops, n_werr, n_bad, n_cancel, n_reject);
    $display("soft stops: %0d, cycles waiting on the ring: %0d, tags reused behind a drop: %0d",
             n_stop, n_wait, n_reuse);
    $display("records with first-search noise: %0d, cancelled entries: %0d", n_first_noise,
             n_cancelled);
    if (n_records < 100 || n_first_noise == 0 || n_cancelled == 0 || n_werr == 0 || n_reject == 0 || n_bad == 0 || n_cancel == 0 || first_tok != 2 ||
        (MODE == 1 && (n_drops == 0 || n_reuse == 0)) || (MODE == 0 && (n_stop == 0 || n_wait == 0))) begin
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
    repeat (CYCLES + 30000) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog expired");
    $finish;
  end

endmodule

module tb_report_writer_flow;
  tb_report_writer #(.MODE(0)) u_tb ();
endmodule

module tb_report_writer_drop;
  tb_report_writer #(.MODE(1)) u_tb ();
endmodule
