localparam int DI_RUNS = 3;
localparam int DI_NOISE = 0;
localparam int DI_STRONG = 1;
localparam int DI_CLIPPED = 2;

function automatic string di_kind_name(int kind);
  return kind == DI_NOISE ? "noise" : kind == DI_STRONG ? "strong" : "clipped";
endfunction

// Doppler shift d_u of root u, the inverse of u modulo L folded below L/2
function automatic int doppler_shift(int length, int u);
  int q = 1;
  while ((q * u) % length != 1) q++;
  return q < length / 2 ? q : length - q;
endfunction

function automatic string scs_text(int scs);
  return scs == SCS_1K25 ? "1.25 kHz" : scs == SCS_5K ? "5 kHz" : scs == SCS_15K ? "15 kHz" :
      "30 kHz";
endfunction

function automatic real scs_hz(int scs);
  return scs == SCS_1K25 ? 1250.0 : scs == SCS_5K ? 5000.0 : scs == SCS_15K ? 15000.0 : 30000.0;
endfunction

// a UE on every preamble of every frequency occasion, at window edges, with paths and Doppler,
// the same in every run
task automatic di_strong_ues(int unsigned desc[256]);
  int length = length_of(ipr_desc_field(desc, "LCODE"));
  int fdm = fdm_of(desc);
  int npre = ipr_desc_field(desc, "NPRE");
  int smask = ipr_desc_field(desc, "SMASK");
  real seq = real'(ipr_desc_field(desc, "NU")) / length;
  real power = -12.0 - 10.0 * $log10(real'(npre) * fdm);
  int cookie = ipr_desc_field(desc, "COOKIE");
  for (int fo = 0; fo < fdm; fo++) begin
    for (int p = 0; p < npre; p++) begin
      int ncs = (desc[48+2*p] >> 20) & 'h7FF;
      int window = ncs == 0 ? length : ncs;
      int nalias = desc[49+2*p] & 3;
      real foff = nalias == 0 ? 0.0 : p % 2 == 0 ? scs_hz(ipr_desc_field(desc, "SCS")) :
          -scs_hz(ipr_desc_field(desc, "SCS"));
      real delay;
      int npaths;
      int id;
      case (p % 4)
        0: begin
          delay = (window - 0.5) * seq;
          npaths = 2;
        end
        1: begin
          delay = 0.25 * seq;
          npaths = 3;
        end
        2: begin
          delay = ((p * 29 + fo * 13 + cookie * 7) % window + ((p * 5 + fo) % 16) / 16.0) * seq;
          npaths = 1;
        end
        default: begin
          delay = (window - 0.05) * seq;
          npaths = 1;
        end
      endcase
      id = ipr_gen_add_ue(desc, fo, p, delay, power, foff, npaths, smask);
      if (id < 0) begin
        env.fail($sformatf("testbench: UE of preamble %0d not added (%0d)", p, id));
        continue;
      end

      // the second path lands one sequence sample later, across the window edge
      if (npaths >= 2 && ipr_gen_set_path(id, 1, seq, -3.0) < 0)
        env.fail("testbench: path not set");
    end
  end
endtask

// alias windows at +d_u and -d_u on every preamble p with p % every == every - 1
function automatic void di_alias(ref int unsigned desc[256], input int every);
  int length = length_of(ipr_desc_field(desc, "LCODE"));
  for (int p = 0; p < ipr_desc_field(desc, "NPRE"); p++) begin
    int slot = desc[48+2*p] & 'h3F;
    int cv = (desc[48+2*p] >> 8) & 'h7FF;
    int ncs = (desc[48+2*p] >> 20) & 'h7FF;
    int u = (desc[16+slot/2] >> (16 * (slot % 2))) & 'h7FF;
    int du = doppler_shift(length, u);
    if (p % every != every - 1) continue;
    if (ipr_desc_set_preamble(desc, p, slot, cv, ncs, 2, du, length - du) != 0)
      env.fail($sformatf("testbench: alias windows of preamble %0d not set", p));
  end
endfunction

typedef struct {
  int fmt;
  int scs;
  int lcode;
  int wide;
  int fdm_log2;
  int smask;
  int root;
  int ncs;
  int npre;
  int alias_every;
  bit vary;
} di_desc_t;

// K of each descriptor of the sequence, zero where not given, and a cancellation level
// committed before each run when not negative
int di_k[$];
int di_gamma = -1;

// occasions, B response after the last sample and NDET of every record, by run
ipr_tb_occ di_occs[DI_RUNS][$];
longint di_response[DI_RUNS][$];
int di_ndet[DI_RUNS][$];
int di_clips[DI_RUNS];

function automatic string di_desc_text(di_desc_t d, int fdm, int nroot);
  return $sformatf("%s at %s, L %0d%s, FDM %0d, SMASK %h, NROOT %0d, NPRE %0d",
                   format_name(d.fmt), scs_text(d.scs), length_of(d.lcode), d.wide ? " wide" : "",
                   fdm, 8'(d.smask), nroot, d.npre);
endfunction

function automatic string di_counts(int run, int first, int count);
  string text = "";
  for (int i = first; i < first + count; i++)
    text = {text, i == first ? "" : " ", $sformatf("%0d", di_ndet[run][i])};
  return text;
endfunction

// one descriptor sequence run three times, on noise, on strong preambles and on clipped input,
// each from rst_n on the same slot plan, against a memory of fixed latency without back-pressure
task automatic di_run(di_desc_t seq[$], int seed, int cookie);
  int records = 0;
  int differ = 0;

  env.mem.ar_ready_pct = 100;
  env.mem.aw_ready_pct = 100;
  env.mem.w_ready_pct = 100;
  env.mem.r_gap_pct = 0;
  env.mem.r_lat_min = 24;
  env.mem.r_lat_max = 24;
  env.mem.b_lat_min = 12;
  env.mem.b_lat_max = 12;
  env.rx.jitter_max = 0;

  for (int run = 0; run < DI_RUNS; run++) begin
    int unsigned desc[256];
    int reference;
    int slot = 0;
    int first_log;
    int first_detections;
    int first_clips;
    int last;

    // a register read cut by the reset would answer with an error
    env.watchdog_cycles = env.cycle + 1_000_000;
    env.consumer_on = 0;
    while (env.consumer_busy) @(posedge env.clk);
    env.bring_up(SFN0, 0, 6, 6);
    env.consumer_period = 300;
    ipr_gen_reset(seed + run);
    ipr_gen_set_noise(-30.0);
    if (run == DI_CLIPPED) ipr_gen_set_gain(24.0);
    if (di_gamma >= 0) begin
      env.stage(REG_GAMMA, di_gamma);
      env.commit();
      while (env.commit_pending) env.wait_cycles(1000);
    end
    first_log = env.mem.log.size();
    first_detections = env.detections;
    first_clips = ipr_gen_clip_count();
    reference = env.rx.time_of_cycle(env.cycle) + 4000;

    foreach (seq[n]) begin
      ipr_tb_occ occ;
      env.make_occasion(desc, seq[n].fmt, seq[n].scs, seq[n].lcode, seq[n].wide,
                        seq[n].fdm_log2, seq[n].smask, cookie + n, SFN0, 0, 0, 0, seq[n].root,
                        seq[n].ncs, seq[n].npre);
      if (seq[n].alias_every != 0) di_alias(desc, seq[n].alias_every);
      if (n < di_k.size()) env.set_k(desc, di_k[n]);
      while (!place_tight(desc, slot, reference, seq[n].scs)) slot++;
      reference = order_reference(desc);
      slot = env.rx.slot_of_time(reference, 62);
      if (run != DI_NOISE) di_strong_ues(desc);
      env.push(desc, occ);
      di_occs[run].push_back(occ);
    end
    env.publish();
    last = di_occs[run].size() - 1;
    env.watchdog_cycles = di_occs[run][last].last_cycle + 400_000;
    env.drain(di_occs[run][last].last_cycle + 300_000 - env.cycle);

    // B response of every record from the occasion's last sample
    for (int n = 0; n <= last; n++) begin
      if (di_occs[run][n].reason != R_ACCEPT)
        env.fail($sformatf("%s run: occasion %0d %s, model bound %0d", di_kind_name(run), n,
                           reason_name(di_occs[run][n].reason), di_occs[run][n].bound));
      for (int f = 0; f < di_occs[run][n].fdm; f++) begin
        int k = first_log + di_response[run].size();
        if (k >= env.mem.log.size()) begin
          env.fail($sformatf("%s run: record %0d of occasion %0d missing", di_kind_name(run), f,
                             n));
          di_response[run].push_back(-1);
          di_ndet[run].push_back(0);
          continue;
        end
        di_response[run].push_back(env.mem.log[k].b_cycle - di_occs[run][n].last_cycle);
        di_ndet[run].push_back(int'(env.mem.log[k].beats[0][22:16]));
      end
    end
    di_clips[run] = ipr_gen_clip_count() - first_clips;
    env.check_counter(REG_CNT_ACCEPT, seq.size(), "CNT_ACCEPT");
    env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
    $display("%s: %s run, %0d records, %0d detections, %0d values clipped", env.test_name,
             di_kind_name(run), di_response[run].size(), env.detections - first_detections,
             di_clips[run]);
  end

  // detections by occasion, and the occasions whose count must follow the samples
  for (int n = 0, i = 0; n < seq.size(); n++) begin
    int fdm = di_occs[0][n].fdm;
    int found = 0;
    $display("%s: occasion %0d (%s), NDET by frequency occasion %s on noise, %s %s",
             env.test_name, n,
             di_desc_text(seq[n], fdm, ipr_desc_field(di_occs[0][n].desc, "NROOT")),
             di_counts(DI_NOISE, i, fdm),
             $sformatf("%s on strong preambles,", di_counts(DI_STRONG, i, fdm)),
             $sformatf("%s on clipped input", di_counts(DI_CLIPPED, i, fdm)));
    for (int f = 0; f < fdm; f++) begin
      found += di_ndet[DI_STRONG][i+f];
      if (seq[n].vary && di_ndet[DI_NOISE][i+f] == di_ndet[DI_STRONG][i+f])
        env.fail($sformatf("testbench: occasion %0d fo %0d detects %0d on noise and on strong preambles",
                           n, f, di_ndet[DI_NOISE][i+f]));
    end
    if (seq[n].vary && 2 * found < seq[n].npre * fdm)
      env.fail($sformatf("testbench: occasion %0d detects %0d of %0d strong preambles", n, found,
                         seq[n].npre * fdm));
    i += fdm;
  end
  if (di_clips[DI_CLIPPED] < 1_000_000)
    env.fail($sformatf("testbench: %0d values clipped in the clipped run", di_clips[DI_CLIPPED]));

  // the same cycle in every run
  for (int n = 0, i = 0; n < seq.size(); n++) begin
    for (int f = 0; f < di_occs[0][n].fdm; f++, i++) begin
      records++;
      if (di_response[DI_NOISE][i] == di_response[DI_STRONG][i] &&
          di_response[DI_NOISE][i] == di_response[DI_CLIPPED][i])
        continue;
      differ++;
      env.fail($sformatf({"occasion %0d (%s) fo %0d: B response %0d, %0d and %0d clocks after ",
                          "the last sample, NDET %0d, %0d and %0d, on noise, strong preambles ",
                          "and clipped input"}, n,
                         di_desc_text(seq[n], di_occs[0][n].fdm,
                                      ipr_desc_field(di_occs[0][n].desc, "NROOT")), f,
                         di_response[DI_NOISE][i], di_response[DI_STRONG][i],
                         di_response[DI_CLIPPED][i], di_ndet[DI_NOISE][i], di_ndet[DI_STRONG][i],
                         di_ndet[DI_CLIPPED][i]));
    end
  end
  $display("MEASURE %s %0d records, %0d with a data-dependent response time", env.test_name,
           records, differ);
endtask

// short and long formats at 30, 15 and 1.25 kHz
task automatic test_data_independence();
  int fmt[9] = '{FMT_C0, FMT_A1, FMT_A2, FMT_0, FMT_A2, FMT_B2, FMT_C2, FMT_B1, FMT_C0};
  int scs[9] = '{SCS_30K, SCS_30K, SCS_15K, SCS_1K25, SCS_30K, SCS_30K, SCS_30K, SCS_30K,
                 SCS_15K};
  int lcode[9] = '{L_139, L_139, L_139, L_839, L_571, L_139, L_139, L_139, L_1151};
  int wide[9] = '{0, 0, 0, 0, 1, 0, 0, 0, 0};
  int fdm_log2[9] = '{3, 2, 1, 0, 1, 0, 3, 0, 0};
  int smask[9] = '{'hFF, 'h0F, 'hF0, 'h33, 'h3C, 'h81, 'h55, 'h01, 'h0F};
  int root[9] = '{37, 11, 70, 129, 100, 5, 61, 23, 300};
  int ncs[9] = '{8, 2, 8, 13, 8, 2, 4, 0, 17};
  int alias_every[9] = '{0, 4, 0, 1, 0, 0, 0, 0, 0};
  di_desc_t seq[$];

  // at L = 139, 64 peaks in one profile lift the noise estimate over them, so only the
  // longer sequences, each on one root, must show many detections
  for (int n = 0; n < 9; n++)
    seq.push_back('{fmt[n], scs[n], lcode[n], wide[n], fdm_log2[n], smask[n], root[n], ncs[n],
                    64, alias_every[n], lcode[n] != L_139});
  env.test_name = "data_independence";
  di_run(seq, 41, 'hD000);
  env.report_end();
endtask
