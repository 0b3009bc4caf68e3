localparam int NMODES = 11;

// rows of the mode table, long formats by format
int mode_fmt[NMODES] = '{FMT_0, FMT_1, FMT_2, FMT_3, FMT_3, -1, -1, -1, -1, -1, -1};
int mode_scs[NMODES] = '{
    SCS_1K25, SCS_1K25, SCS_1K25, SCS_5K, SCS_5K, SCS_15K, SCS_15K, SCS_15K, SCS_30K, SCS_30K,
    SCS_30K
};
int mode_lcode[NMODES] = '{L_839, L_839, L_839, L_839, L_839, L_139, L_1151, L_1151, L_139, L_571,
                           L_571};
int mode_wide[NMODES] = '{0, 0, 0, 0, 1, 0, 0, 1, 0, 0, 1};
int mode_fft[NMODES] = '{8192, 8192, 8192, 2048, 8192, 4096, 4096, 8192, 2048, 2048, 4096};
int short_formats[9] = '{FMT_A1, FMT_A2, FMT_A3, FMT_B1, FMT_B2, FMT_B3, FMT_B4, FMT_C0, FMT_C2};

function automatic int length_of(int lcode);
  case (lcode)
    L_139: return 139;
    L_571: return 571;
    L_839: return 839;
    default: return 1151;
  endcase
endfunction

// earliest symbol from slot k on whose arm point lies more than gap after `after`
function automatic bit modes_place(ref int unsigned desc[256], input int after, input int gap);
  int scs = ipr_desc_field(desc, "SCS");
  bit long_format = is_long(desc);
  int lsym, t_sym, cp_ext, seq_start, last, arm;
  int k = env.rx.slot_of_time(after, 62);
  if (k < 0) k = 0;
  for (int slot = k; slot < k + 16 && slot < 62; slot++) begin
    int num = env.rx.plan_slot[slot];
    int sfn = env.rx.plan_sfn[slot];
    int nslot = scs == SCS_30K ? num % 2 : 0;
    int first = scs != SCS_30K && num % 2 == 1 ? 7 : 0;
    for (int l0 = first; l0 < first + (scs == SCS_30K ? 14 : 7); l0++) begin
      if (long_format && l0 % 7 != 0) continue;
      void'(ipr_desc_set_time(desc, sfn, num / 2, nslot, l0, 0, -1));
      if (ipr_occasion_times(desc, env.act_offset, lsym, t_sym, cp_ext, seq_start, last, arm) != 0)
        continue;
      if (ipr_time_diff(arm, after) > gap) return 1;
    end
  end
  return 0;
endfunction

// frequency occasions inside the region with random gaps
function automatic void spread_bins(ref int unsigned desc[256], input int length, input int fft);
  int limit = fft * 85 / 200;
  int fdm_log2 = $urandom_range(3, 0);
  int room;
  int pos;
  while ((length << fdm_log2) > 2 * limit + 1) fdm_log2--;
  desc[0][6:5] = fdm_log2;
  room = 2 * limit + 1 - (length << fdm_log2);
  pos = -limit;
  for (int f = 0; f < (1 << fdm_log2); f++) begin
    int step = $urandom_range(room, 0) / ((1 << fdm_log2) - f + 1);
    room -= step;
    void'(ipr_desc_set_bin(desc, f, pos + step));
    pos += step + length;
  end
endfunction

// random roots and shifts, with alias windows now and then
function automatic void random_table(ref int unsigned desc[256], input int length);
  int nroot = $urandom_range(4, 1);
  int npre = $urandom_range(64, nroot);
  int slot = 0;
  for (int r = 0; r < nroot; r++) void'(ipr_desc_set_root(desc, r, $urandom_range(length - 1, 1)));
  for (int p = 0; p < 64; p++) begin
    int nalias = $urandom_range(7, 0) == 0 ? $urandom_range(2, 1) : 0;
    int ncs = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(length, 1);
    if (p >= npre) begin
      void'(ipr_desc_set_preamble(desc, p, 0, 0, 0, 0, 0, 0));
      continue;
    end
    if (slot < nroot - 1 && (npre - p <= nroot - 1 - slot || $urandom_range(3, 0) == 0)) slot++;
    void'(ipr_desc_set_preamble(desc, p, slot, $urandom_range(length - 1, 0), ncs, nalias,
                                $urandom_range(length - 1, 0), $urandom_range(length - 1, 0)));
  end
  desc[1][6:0] = nroot;
  desc[1][14:8] = npre;
endfunction

function automatic bit modes_build(output int unsigned desc[256], input int mode, input int cookie);
  int length = length_of(mode_lcode[mode]);
  int fmt = mode_fmt[mode] >= 0 ? mode_fmt[mode] : short_formats[$urandom_range(8, 0)];
  int smask = $urandom_range(255, 1);
  for (int w = 0; w < 256; w++) desc[w] = 0;
  if (ipr_desc_build(desc, fmt, mode_scs[mode], mode_lcode[mode], mode_wide[mode], 0, smask,
                     cookie) != 0) begin
    env.fail($sformatf("testbench: mode %0d with format %0d cannot be built", mode, fmt));
    return 0;
  end
  spread_bins(desc, length, mode_fft[mode]);
  if ($urandom_range(3, 0) != 0)
    ipr_desc_set_nco(desc, int'($urandom_range(600_000_000, 0)) - 300_000_000);
  if ($urandom_range(1, 0)) begin
    int ncs = $urandom_range(4, 0) == 0 ? 0 : $urandom_range(length / 2, 2);
    int npre = $urandom_range(64, 1);
    if (ncs == 0 && npre > 8) npre = $urandom_range(8, 1);
    if (ipr_desc_set_preambles(desc, $urandom_range(length - 1, 1), ncs, npre) < 0)
      env.fail("testbench: preamble table in NR order cannot be built");
  end else begin
    random_table(desc, length);
  end
  return 1;
endfunction

function automatic void add_ues(ref int unsigned desc[256], input int length);
  int npre = ipr_desc_field(desc, "NPRE");
  int nfo = fdm_of(desc);
  int smask = ipr_desc_field(desc, "SMASK");
  real per_sequence_sample = real'(ipr_desc_field(desc, "NU")) / length;
  real spacing = ipr_desc_field(desc, "SCS") == SCS_1K25 ? 1250.0 :
      ipr_desc_field(desc, "SCS") == SCS_5K ? 5000.0 :
      ipr_desc_field(desc, "SCS") == SCS_15K ? 15000.0 : 30000.0;
  repeat ($urandom_range(3, 0)) begin
    int p = $urandom_range(npre - 1, 0);
    int ncs = (desc[48+2*p] >> 20) & 'h7FF;
    int span = ncs == 0 ? length : ncs;
    real delay = real'($urandom_range(16 * (span - 1), 0)) / 16.0 * per_sequence_sample;
    real offset = $urandom_range(2, 0) == 0 ? spacing * (real'($urandom_range(200, 0)) - 100.0) / 1000.0 : 0.0;
    int mask = $urandom_range(1, 0) ? smask : smask & $urandom_range(255, 1);
    if (mask == 0) mask = smask;
    if (ipr_gen_add_ue(desc, $urandom_range(nfo - 1, 0), p, delay,
                       -32.0 + real'($urandom_range(240, 0)) / 10.0, offset,
                       $urandom_range(2, 1), mask) < 0)
      env.fail("testbench: UE not added");
  end
endfunction

task automatic test_random_modes(int group);
  int unsigned desc[256];
  ipr_tb_occ occ;
  int modes[$];
  int after;
  int seed;
  int placed = 0;
  longint end_cycle = 0;

  env.test_name = $sformatf("random_modes_%0d", group);
  env.watchdog_cycles = 20_000_000;
  seed = $urandom;
  env.bring_up();
  ipr_gen_reset(seed);
  ipr_gen_set_noise(-45.0 + real'($urandom_range(200, 0)) / 10.0);
  env.mem.ar_ready_pct = $urandom_range(100, 20);
  env.mem.aw_ready_pct = $urandom_range(100, 40);
  env.mem.w_ready_pct = $urandom_range(100, 50);
  env.mem.r_gap_pct = $urandom_range(40, 0);
  env.mem.b_lat_max = $urandom_range(200, 2);
  env.rx.jitter_max = $urandom_range(24, 0);

  // every row of the mode table over the four groups, then random ones
  case (group)
    1: modes = {0, 3, 6, 8, 9};
    2: modes = {1, 4, 7, 10, 5};
    3: modes = {2, 5, 8, 10};
    default: modes = {3, 4, 6, 7, 9};
  endcase
  repeat (group == 2 || group == 3 ? 1 : 2) modes.push_back($urandom_range(NMODES - 1, 5));
  modes.shuffle();

  after = env.rx.time_of_cycle(env.cycle) + 2500;
  foreach (modes[i]) begin
    int mode = modes[i];
    int length = length_of(mode_lcode[mode]);
    int tries = 0;
    int lsym, t_sym, cp_ext, seq_start, last, arm;
    int limit;

    // redraw a few times to stay within the budget
    do begin
      if (!modes_build(desc, mode, 'h5000 + 16 * group + i)) break;
      if (!modes_place(desc, after, 64 + $urandom_range(3000, 0))) begin
        env.fail($sformatf("testbench: mode %0d finds no room in the slot plan", mode));
        break;
      end
      limit = is_long(desc) ? env.act_long : env.act_short;
      tries++;
    end while (ipr_model_bound(desc) > limit && tries < 6);
    void'(ipr_occasion_times(desc, env.act_offset, lsym, t_sym, cp_ext, seq_start, last, arm));
    add_ues(desc, length);
    env.push(desc, occ);
    placed++;
    $display("random_modes: d%0d mode %0d scs %0d L %0d wide %0d fdm %0d roots %0d pre %0d mask %h nco %0d",
             occ.dindex, mode, mode_scs[mode], length, mode_wide[mode], occ.fdm,
             ipr_desc_field(desc, "NROOT"), ipr_desc_field(desc, "NPRE"), occ.smask,
             int'(desc[6]));
    after = last + support_of(desc);
    if (occ.last_cycle > end_cycle) end_cycle = occ.last_cycle;
  end
  env.publish();
  env.watchdog_cycles = end_cycle + 1_000_000;
  $display("random_modes: seed %0d, %0d occasions up to cycle %0d", seed, placed, end_cycle);
  env.finish();
endtask
