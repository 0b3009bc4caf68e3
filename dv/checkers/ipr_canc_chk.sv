module ipr_canc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         active,
    input logic [  3:0] cx_rd_tag,
    input logic [128:0] cx_rd_hdr,
    input logic         cf_valid,
    input logic [  3:0] cf_tag,
    input logic         sel_valid,
    input logic         sel_ready,
    input logic [  3:0] sel_tag,
    input logic [  2:0] sel_fo,
    input logic [  1:0] sel_slot,
    input logic         sel_hit,
    input logic [  5:0] sel_root,
    input logic [ 18:0] sel_pos,
    input logic         sel_last,
    input logic         rg_req_valid,
    input logic         rg_req_ready,
    input logic [  3:0] rg_req_tag,
    input logic [  5:0] rg_req_root,
    input logic [  1:0] rg_req_lcode,
    input logic         rg_valid,
    input logic         rg_ready,
    input logic [127:0] rg_data,
    input logic         rg_last,
    input logic         st_rd_en,
    input logic         st_rd_half,
    input logic [  2:0] st_rd_stream,
    input logic [  9:0] st_rd_addr,
    input logic [  3:0] st_wr_en,
    input logic         st_wr_half,
    input logic [  2:0] st_wr_stream,
    input logic [ 39:0] st_wr_addr,
    input logic         sh_valid,
    input logic [  3:0] sh_tag,
    input logic [  2:0] sh_fo,
    input logic [  2:0] sh_stream,
    input logic         done_valid,
    input logic [  3:0] done_tag
);

  localparam int LEN[4] = '{139, 571, 839, 1151};
  localparam int LEN_BITS[4] = '{8, 10, 10, 11};
  localparam int T_XG = 40;
  localparam int T_XE = 64;
  localparam int DONE_GAP = 3;

  // header fields, format of the canceller's read port
  logic [  1:0] h_lcode;
  logic [  1:0] h_fdm_log2;
  logic [  7:0] h_smask;
  logic [  2:0] h_k;
  logic         h_half;
  logic         h_double;
  logic [103:0] h_bins;

  logic [3:0] occ_tag;
  int f_count, k_value, s_count, words, len, t_x;
  int reads, write_words, shifts, beats, expected_writes;
  longint trigger_time, last_write_time, now;
  bit cf_seen, sel_done, have_trigger, running;
  int worst_tx, worst_margin, occasions;
  int slots_fo[$], slots_slot[$];
  bit [7:0] shift_seen[8];

  function automatic int streams_of(logic [7:0] mask);
    int n = 0;
    for (int i = 0; i < 8; i++) n += mask[i];
    return n;
  endfunction

  function automatic int bound_of(int f, int k, int s, int l, int n_l);
    int w_s = (l + 3) / 4 + 1;
    int g_l = ((l + 3) / 4 > 20 + 5 * n_l) ? (l + 3) / 4 : 20 + 5 * n_l;
    int g_p = g_l > w_s ? g_l : w_s;
    int s2 = s > 2 ? s : 2;
    return 24 + 5 * n_l + f * (g_p + (s - 1) * w_s + T_XG) + f * k * (g_p + (s2 - 1) * w_s + T_XG)
        + w_s + T_XE;
  endfunction

  // hand-shakes held until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_req_valid && !rg_req_ready |=> rg_req_valid && $stable(
      rg_req_tag
  ) && $stable(
      rg_req_root
  ) && $stable(
      rg_req_lcode
  ))
  else $error("root request changed before it was taken");

  a_sel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid && !sel_ready |=> sel_valid && $stable(
      sel_tag
  ) && $stable(
      sel_fo
  ) && $stable(
      sel_slot
  ) && $stable(
      sel_hit
  ) && $stable(
      sel_root
  ) && $stable(
      sel_pos
  ) && $stable(
      sel_last
  ))
  else $error("selection slot changed before it was taken");

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_valid && !rg_ready |=> rg_valid && $stable(
      rg_data
  ) && $stable(
      rg_last
  ))
  else $error("root beat changed before it was taken");

  // one-port banks
  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(st_rd_en && (st_wr_en != 4'd0) && st_rd_half == st_wr_half &&
        st_rd_stream == st_wr_stream))
  else
    $error(
        "read and write of one bank in one clock, half %0d stream %0d", st_rd_half, st_rd_stream
    );

  a_store_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> !st_rd_en && st_wr_en == 4'd0 && !rg_req_valid && !sh_valid)
  else $error("store access or request outside an occasion");

  a_addr_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_wr_en != 4'd0 |-> st_wr_addr[9:0] == st_wr_addr[19:10] &&
      st_wr_addr[9:0] == st_wr_addr[29:20] && st_wr_addr[9:0] == st_wr_addr[39:30])
  else $error("one write with several addresses");

  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      cf_seen = 0;
      sel_done = 0;
      have_trigger = 0;
      running = 0;
      slots_fo.delete();
      slots_slot.delete();
    end else begin
      now++;

      // start: the later of the first-search end and the last slot
      if (sel_valid && sel_ready) begin
        slots_fo.push_back(sel_fo);
        slots_slot.push_back(sel_slot);
        a_sel_tag :
        assert (!(cf_seen || slots_fo.size() > 1) || sel_tag == occ_tag)
        else $error("selection tag %0d, occasion tag %0d", sel_tag, occ_tag);
        occ_tag = sel_tag;
        if (sel_last) sel_done = 1;
      end
      if (cf_valid) begin
        a_cf_once :
        assert (!cf_seen && !running)
        else $error("second cf pulse before the occasion was taken");
        a_cf_tag :
        assert (slots_fo.size() == 0 || cf_tag == occ_tag)
        else $error("cf tag %0d, selection tag %0d", cf_tag, occ_tag);
        cf_seen = 1;
        occ_tag = cf_tag;
      end
      if (cf_seen && sel_done && !have_trigger) begin
        have_trigger = 1;
        trigger_time = now;
      end

      if (active && !running) begin
        running = 1;
        h_lcode = cx_rd_hdr[107:106];
        h_fdm_log2 = cx_rd_hdr[105:104];
        h_smask = cx_rd_hdr[119:112];
        h_k = cx_rd_hdr[122:120];
        h_half = cx_rd_hdr[123];
        h_double = cx_rd_hdr[124];
        h_bins = cx_rd_hdr[103:0];
        f_count = 1 << h_fdm_log2;
        k_value = h_k;
        s_count = streams_of(h_smask);
        len = LEN[h_lcode];
        words = (len + 3) / 4 + 1;
        t_x = bound_of(f_count, k_value, s_count, len, LEN_BITS[h_lcode]);
        expected_writes = 0;
        for (int f = 0; f < f_count; f++) begin
          expected_writes += k_value * s_count * ((int'(h_bins[f*13+:2]) + len - 1) / 4 + 1);
        end
        reads = 0;
        write_words = 0;
        shifts = 0;
        beats = 0;
        for (int f = 0; f < 8; f++) shift_seen[f] = 8'd0;
        a_trigger :
        assert (have_trigger)
        else $error("occasion started before both its cf pulse and its last slot");
        a_slot_count :
        assert (slots_fo.size() == f_count * k_value)
        else $error("%0d selection slots for F = %0d, K = %0d", slots_fo.size(), f_count, k_value);
        for (int i = 0; i < slots_fo.size(); i++) begin
          a_slot_order :
          assert (k_value > 0 && slots_fo[i] == i / k_value && slots_slot[i] == i % k_value)
          else $error("selection slot %0d is (%0d, %0d)", i, slots_fo[i], slots_slot[i]);
        end
      end

      // reads and writes inside the occasion's words and half
      if (running && st_rd_en) begin
        reads++;
        a_rd_range :
        assert (st_rd_addr < (h_double ? f_count / 2 : f_count) * words)
        else $error("read of word %0d outside the occasion", st_rd_addr);
        a_rd_half :
        assert (h_double || st_rd_half == h_half)
        else $error("read of the other half");
        a_rd_stream :
        assert (h_smask[st_rd_stream])
        else $error("read of stream %0d outside the mask", st_rd_stream);
      end
      if (running && st_wr_en != 4'd0) begin
        write_words++;
        last_write_time = now;
        a_wr_range :
        assert (st_wr_addr[9:0] < (h_double ? f_count / 2 : f_count) * words)
        else $error("write of word %0d outside the occasion", st_wr_addr[9:0]);
        a_wr_half :
        assert (h_double || st_wr_half == h_half)
        else $error("write of the other half");
        a_wr_stream :
        assert (h_smask[st_wr_stream])
        else $error("write of stream %0d outside the mask", st_wr_stream);
      end
      if (running && rg_valid && rg_ready) begin
        beats++;
        a_rg_last :
        assert (rg_last == (beats % ((len + 3) / 4) == 0))
        else $error("rg_last on beat %0d of a sequence", beats);
      end
      if (sh_valid) begin
        shifts++;
        a_sh_once :
        assert (!shift_seen[sh_fo][sh_stream] && h_smask[sh_stream] && sh_fo < f_count)
        else $error("shift of (%0d, %0d) twice or outside the occasion", sh_fo, sh_stream);
        shift_seen[sh_fo][sh_stream] = 1'b1;
        a_sh_tag :
        assert (sh_tag == cx_rd_tag)
        else $error("shift with another tag");
      end

      // done after the last write and every shift, within T_X
      if (done_valid) begin
        a_done_running :
        assert (running)
        else $error("done outside an occasion");
        a_done_reads :
        assert (reads == f_count * (k_value + 1) * s_count * words)
        else $error("%0d reads, expected %0d", reads, f_count * (k_value + 1) * s_count * words);
        a_done_writes :
        assert (write_words == expected_writes)
        else $error("%0d written words, expected %0d", write_words, expected_writes);
        a_done_after_write :
        assert (now - last_write_time >= DONE_GAP)
        else $error("done %0d clocks after the last write", now - last_write_time);
        a_done_shifts :
        assert (shifts == f_count * s_count)
        else $error("%0d shifts before done, expected %0d", shifts, f_count * s_count);
        a_done_beats :
        assert (beats == f_count * k_value * ((len + 3) / 4))
        else
          $error("%0d root beats taken, expected %0d", beats, f_count * k_value * ((len + 3) / 4));
        a_done_tag :
        assert (done_tag == cx_rd_tag)
        else $error("done with another tag");
        a_t_x :
        assert (now - trigger_time <= t_x)
        else $error("T_X exceeded: %0d clocks against %0d", now - trigger_time, t_x);
        if (occasions == 0 || now - trigger_time > worst_tx) worst_tx = int'(now - trigger_time);
        if (occasions == 0 || t_x - int'(now - trigger_time) < worst_margin)
          worst_margin = t_x - int'(now - trigger_time);
        $display("MEASURE canc_t_x %0d clocks against T_X %0d (L %0d, F %0d, K %0d, S %0d)",
                 now - trigger_time, t_x, len, f_count, k_value, s_count);
        occasions++;
        running = 0;
        have_trigger = 0;
        cf_seen = 0;
        sel_done = 0;
        slots_fo.delete();
        slots_slot.delete();
      end
    end
  end

  final begin
    if (occasions > 0) begin
      $display("MEASURE canc_t_x worst %0d clocks, least margin %0d clocks over %0d occasions",
               worst_tx, worst_margin, occasions);
    end
  end

endmodule
