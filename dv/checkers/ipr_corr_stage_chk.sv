module ipr_corr_stage_chk #(
    parameter int TW = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic [  31:0] tm_count,
    // accepted occasions
    input logic          adm_push,
    input logic [TW-1:0] adm_tag,
    input logic [  31:0] adm_last,
    input logic [   1:0] adm_dec,
    input logic [   3:0] adm_fft_log2,
    input logic [   3:0] adm_ifft_log2,
    input logic [   8:0] adm_windows,
    // forward transform
    input logic          fin_valid,
    input logic          fin_ready,
    input logic          fin_last,
    input logic [TW-1:0] fin_tag,
    input logic          fout_valid,
    input logic          fout_last,
    input logic [TW-1:0] fout_tag,
    // inverse transform input
    input logic          core_valid,
    input logic          core_ready,
    input logic          core_last,
    input logic [TW-1:0] core_tag,
    input logic          core_last_stream,
    input logic          core_pass,
    // cancellation
    input logic          cf_valid,
    input logic [TW-1:0] cf_tag,
    input logic          sel_valid,
    input logic          sel_ready,
    input logic          sel_last,
    input logic [TW-1:0] sel_tag,
    input logic          cx_done_valid,
    input logic [TW-1:0] cx_done_tag,
    input logic [   2:0] seq_k,
    input logic [   1:0] seq_fdm_log2,
    input logic [   7:0] seq_smask,
    input logic [   8:0] seq_words,
    input logic [   1:0] seq_lcode,
    // profiles and detector
    input logic          pf_valid,
    input logic          pf_ready,
    input logic [TW-1:0] pf_tag,
    input logic [   3:0] pf_log2n,
    input logic          pf_last,
    input logic          pf_pass,
    input logic          pf_done,
    input logic          dr_occ_done,
    input logic [TW-1:0] dr_occ_tag
);

  // stage limits of the latency bound
  localparam int T_FE_SHORT = 192;
  localparam int T_FE_LONG = 1152;
  localparam int T_FL_BASE = 72;
  localparam int T_CS = 112;
  localparam int T_CL_BASE = 72;
  localparam int C_D_BASE = 4;
  localparam int T_DL_WINDOW = 3;
  localparam int T_XG = 40;
  localparam int T_XE = 64;
  localparam int NONE = -1000000;

  // the nominal cycle of sample c is 4c
  longint now;
  logic [31:0] count_q;
  always @(posedge clk) begin
    if (tm_count != count_q) now = 4 * longint'(tm_count);
    else now = now + 1;
    count_q = tm_count;
  end

  longint origin[1<<TW];
  int dec_of[1<<TW];
  int quarter_n[1<<TW];
  int windows_of[1<<TW];
  bit started[1<<TW];
  longint first_spectrum[1<<TW];
  bit corr_seen[1<<TW];
  longint last_done[1<<TW];
  bit last_second[1<<TW];
  longint first_done[1<<TW];
  bit first_ended[1<<TW];
  longint cf_time[1<<TW];
  longint sel_time[1<<TW];
  longint cx_done_time[1<<TW];
  bit cf_seen[1<<TW];
  bit sel_seen[1<<TW];
  bit second_waits[1<<TW];
  int tx_limit[1<<TW];

  longint fin_end_q[$];
  int fin_quarter_q[$];
  longint fin_prev_end;
  int fin_prev_quarter;
  longint core_prev_end;
  longint last_stream_end_q[$];
  bit held_q[$];
  longint announce_q[$];
  int announce_quarter_q[$];
  int announce_tag_q[$];
  bit announce_last_q[$];
  bit announce_pass_q[$];
  bit announce_held;
  longint done_prev;

  // worst excess over the plain cost of each stage
  int worst_fe[4];
  int worst_fl;
  int worst_cs;
  int worst_cl;
  int worst_ds;
  int worst_pass;
  int worst_dl;
  int worst_tx;
  int least_tx_margin;
  int worst_cs2;
  int worst_dl_sel;
  int worst_dl_mg;
  int tx_unseen;
  int checked;
  int slow_passes;
  int waited_cl;

  initial begin
    foreach (worst_fe[i]) worst_fe[i] = NONE;
    worst_fl = NONE;
    worst_cs = NONE;
    worst_cl = NONE;
    worst_ds = NONE;
    worst_pass = NONE;
    worst_dl = NONE;
    worst_tx = NONE;
    least_tx_margin = -NONE;
    worst_cs2 = NONE;
    worst_dl_sel = NONE;
    worst_dl_mg = NONE;
    tx_unseen = 0;
    checked = 0;
    slow_passes = 0;
    waited_cl = 0;
    fin_prev_end = 0;
    fin_prev_quarter = 0;
    core_prev_end = 0;
    done_prev = 0;
  end

  // T_X of the occasion the correlator holds between its searches
  function automatic int cancel_limit();
    int len, bits, words, gen, pass, streams, first_beat;
    case (seq_lcode)
      2'd0: len = 139;
      2'd1: len = 571;
      2'd2: len = 839;
      default: len = 1151;
    endcase
    bits = $clog2(len + 1);
    words = seq_words;
    gen = (len + 3) / 4 > 20 + 5 * bits ? (len + 3) / 4 : 20 + 5 * bits;
    pass = gen > words ? gen : words;
    streams = $countones(seq_smask);
    first_beat = 24 + 5 * bits;
    return first_beat + (1 << seq_fdm_log2) * (pass + (streams - 1) * words + T_XG)
        + (1 << seq_fdm_log2) * seq_k * (pass + ((streams > 2 ? streams : 2) - 1) * words + T_XG)
        + words + T_XE;
  endfunction

  task automatic fail(string what);
    $error("stage limit: %s", what);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fin_end_q.delete();
      fin_quarter_q.delete();
      last_stream_end_q.delete();
      held_q.delete();
      announce_q.delete();
      announce_quarter_q.delete();
      announce_tag_q.delete();
      announce_last_q.delete();
      announce_pass_q.delete();
      announce_held = 1'b0;
      foreach (started[t]) started[t] = 1'b0;
      foreach (cf_seen[t]) cf_seen[t] = 1'b0;
      foreach (first_ended[t]) first_ended[t] = 1'b0;
      foreach (sel_seen[t]) sel_seen[t] = 1'b0;
      foreach (second_waits[t]) second_waits[t] = 1'b0;
    end else begin
      // occasion origin E
      if (adm_push) begin
        origin[adm_tag] = 4 * longint'(adm_last);
        dec_of[adm_tag] = adm_dec;
        quarter_n[adm_tag] = (1 << adm_fft_log2) / 4;
        windows_of[adm_tag] = adm_windows;
        started[adm_tag] = 1'b0;
        corr_seen[adm_tag] = 1'b0;
        first_spectrum[adm_tag] = -1;
      end

      // T_FE when the core input was idle and no drain was pending
      if (fin_valid && fin_ready) begin
        if (!started[fin_tag]) begin
          automatic int span = int'(now - origin[fin_tag]);
          automatic int limit = dec_of[fin_tag] <= 1 ? T_FE_SHORT : T_FE_LONG;
          started[fin_tag] = 1'b1;
          if (now - fin_prev_end > 2 && (quarter_n[fin_tag] == fin_prev_quarter ||
              now - fin_prev_end > fin_prev_quarter + T_FL_BASE)) begin
            checked++;
            if (span > worst_fe[dec_of[fin_tag]]) worst_fe[dec_of[fin_tag]] = span;
            if (span > limit)
              fail($sformatf("T_FE %0d of tag %0d above %0d", span, fin_tag, limit));
          end
        end
        if (fin_last) begin
          fin_end_q.push_back(now);
          fin_quarter_q.push_back(quarter_n[fin_tag]);
          fin_prev_end = now;
          fin_prev_quarter = quarter_n[fin_tag];
        end
      end

      // T_FL
      if (fout_valid && fout_last && fin_end_q.size() > 0) begin
        automatic int excess = int'(now - fin_end_q.pop_front()) - fin_quarter_q.pop_front();
        checked++;
        if (first_spectrum[fout_tag] < 0) first_spectrum[fout_tag] = now;
        if (excess > worst_fl) worst_fl = excess;
        if (excess > T_FL_BASE) fail($sformatf("T_FL of N/4 + %0d", excess));
      end

      // cancellation: T_X from the later of cf and the last selection slot,
      // T_CS of the second search from done
      if (cf_valid) begin
        cf_time[cf_tag] = now;
        cf_seen[cf_tag] = 1'b1;
        tx_limit[cf_tag] = cancel_limit();
      end
      if (sel_valid && sel_ready && sel_last) begin
        sel_time[sel_tag] = now;
        sel_seen[sel_tag] = 1'b1;
        if (first_ended[sel_tag] &&
            int'(now - first_done[sel_tag]) - T_DL_WINDOW * windows_of[sel_tag] > worst_dl_sel)
          worst_dl_sel = int'(now - first_done[sel_tag]) - T_DL_WINDOW * windows_of[sel_tag];
        first_ended[sel_tag] = 1'b0;
      end
      if (cx_done_valid) begin
        if (cf_seen[cx_done_tag] && sel_seen[cx_done_tag]) begin
          automatic longint start = cf_time[cx_done_tag] > sel_time[cx_done_tag] ?
              cf_time[cx_done_tag] : sel_time[cx_done_tag];
          automatic int span = int'(now - start);
          checked++;
          if (span > worst_tx) worst_tx = span;
          if (tx_limit[cx_done_tag] - span < least_tx_margin)
            least_tx_margin = tx_limit[cx_done_tag] - span;
          if (span > tx_limit[cx_done_tag])
            fail($sformatf("T_X %0d of tag %0d above %0d", span, cx_done_tag,
                           tx_limit[cx_done_tag]));
        end else begin
          tx_unseen++;
        end
        cf_seen[cx_done_tag] = 1'b0;
        sel_seen[cx_done_tag] = 1'b0;
        cx_done_time[cx_done_tag] = now;
        second_waits[cx_done_tag] = 1'b1;
      end
      if (core_valid && core_ready && core_pass && second_waits[core_tag]) begin
        automatic int span = int'(now - cx_done_time[core_tag]);
        checked++;
        second_waits[core_tag] = 1'b0;
        if (span > worst_cs2) worst_cs2 = span;
        if (span > T_CS) fail($sformatf("T_CS %0d of the second search of tag %0d", span, core_tag));
      end

      // T_CS when the correlator waited for the first spectrum
      if (core_valid && core_ready) begin
        if (!corr_seen[core_tag]) begin
          corr_seen[core_tag] = 1'b1;
          if (first_spectrum[core_tag] >= 0 && core_prev_end < first_spectrum[core_tag]) begin
            automatic int span = int'(now - first_spectrum[core_tag]);
            checked++;
            if (span > worst_cs) worst_cs = span;
            if (span > T_CS) fail($sformatf("T_CS %0d of tag %0d", span, core_tag));
          end
        end
        core_prev_end = now;
        if (core_last && core_last_stream) begin
          last_stream_end_q.push_back(now);
          held_q.push_back(1'b0);
        end
      end

      // T_CL, to the first cycle of the announcement. A job whose profile
      // waited behind a held announcement is left out, because the bound
      // counts that wait in its detector terms.
      if (pf_valid && !announce_held && last_stream_end_q.size() > 0) begin
        automatic int excess = int'(now - last_stream_end_q.pop_front()) - (1 << pf_log2n) / 4;
        automatic bit waited = held_q.pop_front();
        if (!waited) begin
          checked++;
          if (excess > worst_cl) worst_cl = excess;
          if (excess > T_CL_BASE) fail($sformatf("T_CL of M/4 + %0d", excess));
        end else begin
          waited_cl++;
        end
        announce_q.push_back(now);
        announce_quarter_q.push_back((1 << pf_log2n) / 4);
        announce_tag_q.push_back(pf_tag);
        announce_last_q.push_back(pf_last);
        announce_pass_q.push_back(pf_pass);
      end
      announce_held = pf_valid && !pf_ready;
      if (announce_held) foreach (held_q[i]) held_q[i] = 1'b1;

      // detector stages are measured here and checked by the detector's own
      // tests, because its pass interval grows with the windows of a profile
      if (pf_done && announce_q.size() > 0) begin
        automatic longint announced = announce_q.pop_front();
        automatic int quarter = announce_quarter_q.pop_front();
        automatic int tag = announce_tag_q.pop_front();
        automatic bit last = announce_last_q.pop_front();
        automatic bit second = announce_pass_q.pop_front();
        if (announced >= done_prev) begin
          if (int'(now - announced) - 2 * quarter > worst_ds)
            worst_ds = int'(now - announced) - 2 * quarter;
        end else begin
          if (int'(now - done_prev) - quarter > worst_pass)
            worst_pass = int'(now - done_prev) - quarter;
          if (now - done_prev > quarter + C_D_BASE) slow_passes++;
        end
        done_prev = now;
        if (last) begin
          last_done[tag] = now;
          last_second[tag] = second;
          if (!second) begin
            first_done[tag]  = now;
            first_ended[tag] = 1'b1;
          end
        end
      end

      // with cancellation the record follows the merge
      if (dr_occ_done) begin
        automatic int span = int'(now - last_done[dr_occ_tag]) - T_DL_WINDOW * windows_of[dr_occ_tag];
        if (last_second[dr_occ_tag]) begin
          if (span > worst_dl_mg) worst_dl_mg = span;
        end else if (span > worst_dl) begin
          worst_dl = span;
        end
      end
    end
  end

  function automatic string seen(int value);
    return value == NONE ? "none" : $sformatf("%0d", value);
  endfunction

  final begin
    if (checked > 0) begin
      $display("MEASURE stage_t_fe %s %s %s %s clocks by decimation 1, 2, 3 and 12", seen(
               worst_fe[0]), seen(worst_fe[1]), seen(worst_fe[2]), seen(worst_fe[3]));
      $display("MEASURE stage_t_fl N/4 + %s clocks", seen(worst_fl));
      $display("MEASURE stage_t_cs %s clocks", seen(worst_cs));
      $display("MEASURE stage_t_cl M/4 + %s clocks, %0d jobs behind a held profile left out",
               seen(worst_cl), waited_cl);
      $display("MEASURE stage_t_ds M/2 + %s clocks", seen(worst_ds));
      $display("MEASURE stage_pass M/4 + %s clocks, %0d passes above M/4 + %0d", seen(worst_pass),
               slow_passes, C_D_BASE);
      $display("MEASURE stage_t_dl %s + 3 W_L clocks", seen(worst_dl));
      $display("MEASURE stage_t_x %s clocks, least margin %s, %0d phases without a selection seen",
               seen(worst_tx), least_tx_margin == -NONE ? "none" : $sformatf("%0d", least_tx_margin),
               tx_unseen);
      $display("MEASURE stage_t_cs2 %s clocks", seen(worst_cs2));
      $display("MEASURE stage_t_dl_sel %s + 3 W_L clocks (T_DL + T_SEL)", seen(worst_dl_sel));
      $display("MEASURE stage_t_dl_mg %s + 3 W_L clocks (T_DL + T_MG)", seen(worst_dl_mg));
    end
  end

endmodule
