module ipr_tb_rx
  import ipr_tb_pkg::*;
(
    input  logic         clk,
    input  longint       cycle,
    output logic [255:0] tdata,
    output logic [  7:0] tuser,
    output logic [  7:0] tvalid,
    input  logic [  7:0] tready,
    output logic         slot_strobe,
    output logic [  9:0] slot_sfn,
    output logic [  4:0] slot_num
);

  localparam int MAX_SLOTS = 64;
  localparam int NSTREAM = 8;

  localparam int INJ_NONE = 0;
  localparam int INJ_GAP = 1;
  localparam int INJ_OVERFLOW = 2;
  localparam int INJ_SLIP = 3;

  // slot plan, followed by the strobe and by every stream, from a warm-up slot at index -1
  longint slot_cycle[-1:MAX_SLOTS-1];
  int plan_sfn[-1:MAX_SLOTS-1];
  int plan_slot[-1:MAX_SLOTS-1];
  bit running = 0;
  int strobe_index = 0;

  // stream settings
  int jitter_max = 24;
  int skew[NSTREAM];
  int inj_kind[NSTREAM];
  int inj_slot[NSTREAM];
  int inj_sample[NSTREAM];
  int inj_count[NSTREAM];
  int flag_slot[NSTREAM];
  int flag_sample[NSTREAM];

  // stream state
  int cur_slot[NSTREAM];
  int cur_sample[NSTREAM];
  int extra_left[NSTREAM];
  int offset[NSTREAM];
  longint present_at[NSTREAM];
  longint last_present[NSTREAM];
  bit loaded[NSTREAM];
  int dropped[NSTREAM];
  int sent[NSTREAM];

  initial begin
    tdata = '0;
    tuser = '0;
    tvalid = '0;
    slot_strobe = 1'b0;
    slot_sfn = '0;
    slot_num = '0;
    for (int s = 0; s < NSTREAM; s++) begin
      skew[s] = 0;
      inj_kind[s] = INJ_NONE;
      flag_slot[s] = -2;
      loaded[s] = 0;
      dropped[s] = 0;
      sent[s] = 0;
    end
  end

  // plan of contiguous slots from the first strobe
  function automatic void plan(longint first_cycle, int sfn, int slot);
    if (--slot < 0) begin
      slot = SLOTS_PER_FRAME - 1;
      sfn = (sfn + 1023) % 1024;
    end
    for (int k = -1; k < MAX_SLOTS; k++) begin
      slot_cycle[k] = first_cycle + longint'(k) * SLOT_CYCLES;
      plan_sfn[k] = sfn;
      plan_slot[k] = slot;
      if (++slot == SLOTS_PER_FRAME) begin
        slot = 0;
        sfn = (sfn + 1) % 1024;
      end
    end
  endfunction

  // strobe k and every later one move by delta clocks
  function automatic void shift_from(int k, int delta);
    for (int i = k; i < MAX_SLOTS; i++) slot_cycle[i] += delta;
  endfunction

  // slot k and every later one are renumbered from sfn and slot
  function automatic void jump_from(int k, int sfn, int slot);
    for (int i = k; i < MAX_SLOTS; i++) begin
      plan_sfn[i] = sfn;
      plan_slot[i] = slot;
      if (++slot == SLOTS_PER_FRAME) begin
        slot = 0;
        sfn = (sfn + 1) % 1024;
      end
    end
  endfunction

  function automatic void inject(int s, int kind, int k, int n, int count);
    inj_kind[s] = kind;
    inj_slot[s] = k;
    inj_sample[s] = n;
    inj_count[s] = count;
  endfunction

  // one more first-of-slot flag, on sample n of slot k, beside any injection
  function automatic void flag_extra(int s, int k, int n);
    flag_slot[s] = k;
    flag_sample[s] = n;
  endfunction

  function automatic int slot_len(int k);
    return int'((slot_cycle[k+1] - slot_cycle[k]) / 4);
  endfunction

  function automatic int slot_time(int k);
    return ipr_time(plan_sfn[k], plan_slot[k] * SLOT_SAMPLES);
  endfunction

  // slot whose samples contain time t, searched from the newest slot down
  function automatic int slot_of_time(int t, int upto);
    for (int k = upto; k >= -1; k--) begin
      int d = ipr_time_diff(t, slot_time(k));
      if (d >= 0 && d < slot_len(k)) return k;
    end
    return -2;
  endfunction

  function automatic longint cycle_of_time(int t);
    int k = slot_of_time(t, MAX_SLOTS - 2);
    if (k < -1) return -1;
    return slot_cycle[k] + 4 * longint'(ipr_time_diff(t, slot_time(k)));
  endfunction

  function automatic int slot_of_cycle(longint c);
    for (int k = MAX_SLOTS - 2; k >= -1; k--) if (slot_cycle[k] <= c) return k;
    return -2;
  endfunction

  // count whose nominal cycle is at or before c
  function automatic int time_of_cycle(longint c);
    int k = slot_of_cycle(c);
    if (k < -1) k = -1;
    return ipr_time(plan_sfn[k], plan_slot[k] * SLOT_SAMPLES + int'((c - slot_cycle[k]) / 4));
  endfunction

  function automatic longint nominal(int s);
    return slot_cycle[cur_slot[s]] + 4 * longint'(cur_sample[s]);
  endfunction

  function automatic void schedule(int s);
    int lo = -jitter_max;
    int hi = jitter_max;
    longint t;
    offset[s] += int'($urandom_range(4, 0)) - 2;
    if (offset[s] < lo) offset[s] = lo;
    if (offset[s] > hi) offset[s] = hi;
    t = nominal(s) + skew[s] + offset[s];
    if (extra_left[s] > 0 || t <= last_present[s]) t = last_present[s] + 1;
    present_at[s] = t;
  endfunction

  function automatic void enter(int s);
    if (inj_kind[s] == INJ_GAP && cur_slot[s] == inj_slot[s] && cur_sample[s] == inj_sample[s]) begin
      cur_sample[s] += inj_count[s];
      dropped[s] += inj_count[s];
      inj_kind[s] = INJ_NONE;
    end
    if (cur_sample[s] >= slot_len(cur_slot[s])) begin
      cur_sample[s] -= slot_len(cur_slot[s]);
      cur_slot[s]++;
    end
    if (inj_kind[s] == INJ_OVERFLOW && cur_slot[s] == inj_slot[s] &&
        cur_sample[s] == inj_sample[s]) begin
      extra_left[s] = inj_count[s];
      inj_kind[s] = INJ_NONE;
    end
    schedule(s);
  endfunction

  function automatic void advance(int s);
    if (extra_left[s] > 0) extra_left[s]--;
    else cur_sample[s]++;
    if (cur_sample[s] >= slot_len(cur_slot[s])) begin
      cur_sample[s] = 0;
      cur_slot[s]++;
    end
    enter(s);
  endfunction

  function automatic void start(longint first_cycle, int sfn, int slot);
    plan(first_cycle, sfn, slot);
    strobe_index = -1;
    for (int s = 0; s < NSTREAM; s++) begin
      cur_slot[s] = -1;
      cur_sample[s] = 0;
      extra_left[s] = 0;
      offset[s] = 0;
      last_present[s] = slot_cycle[-1] - 64;
      enter(s);
    end
    running = 1;
  endfunction

  // first strobe at first_cycle with no warm-up strobe before it, streams from lead samples
  // before it and shift clocks off their nominal cycles
  function automatic void start_cold(longint first_cycle, int sfn, int slot, int lead, int shift);
    plan(first_cycle, sfn, slot);
    strobe_index = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      skew[s] = shift;
      cur_slot[s] = lead > 0 ? -1 : 0;
      cur_sample[s] = lead > 0 ? SLOT_SAMPLES - lead : 0;
      extra_left[s] = 0;
      offset[s] = 0;
      last_present[s] = nominal(s) + shift - 64;
      enter(s);
    end
    running = 1;
  endfunction

  always @(posedge clk) begin
    if (running) begin
      // strobe
      slot_strobe <= 1'b0;
      if (slot_cycle[strobe_index] == cycle + 1) begin
        slot_strobe <= 1'b1;
        slot_sfn <= plan_sfn[strobe_index][9:0];
        slot_num <= plan_slot[strobe_index][4:0];
        strobe_index++;
      end

      // streams, a sample past its window is lost as a real-time source would lose it
      for (int s = 0; s < NSTREAM; s++) begin
        if (tvalid[s] && tready[s]) begin
          sent[s]++;
          last_present[s] = cycle;
          advance(s);
          tvalid[s] <= 1'b0;
        end else if (tvalid[s] && cycle > nominal(s) + 32 && extra_left[s] == 0) begin
          dropped[s]++;
          last_present[s] = cycle;
          advance(s);
          tvalid[s] <= 1'b0;
        end
        if (!(tvalid[s] && !tready[s]) && present_at[s] <= cycle + 1) begin
          automatic int k = cur_slot[s];
          automatic int n = cur_sample[s];
          automatic bit first = n == 0 && extra_left[s] == 0;
          if (inj_kind[s] == INJ_SLIP && k == inj_slot[s] && n == inj_sample[s]) begin
            first = 1;
            inj_kind[s] = INJ_NONE;
          end
          if (k == flag_slot[s] && n == flag_sample[s]) begin
            first = 1;
            flag_slot[s] = -2;
          end
          tvalid[s] <= 1'b1;
          tuser[s] <= first;
          tdata[32*s+:32] <= ipr_gen_sample(s, plan_sfn[k], plan_slot[k] * SLOT_SAMPLES + n);
        end
      end
    end
  end

endmodule
