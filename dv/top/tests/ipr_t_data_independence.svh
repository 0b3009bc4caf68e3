localparam int DI_RUNS = 3;
localparam int DI_OCCASIONS = 9;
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

// 64 preambles in every frequency occasion, at window edges, with paths and Doppler, the same
// in every run
task automatic di_strong_ues(int unsigned desc[256]);
  int length = length_of(ipr_desc_field(desc, "LCODE"));
  int fdm = fdm_of(desc);
  int smask = ipr_desc_field(desc, "SMASK");
  real seq = real'(ipr_desc_field(desc, "NU")) / length;
  real power = -12.0 - 10.0 * $log10(64.0 * fdm);
  int cookie = ipr_desc_field(desc, "COOKIE");
  for (int fo = 0; fo < fdm; fo++) begin
    for (int p = 0; p < 64; p++) begin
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

// one descriptor sequence run three times, on noise, on strong preambles and on clipped input,
// against a memory of fixed latency without back-pressure
task automatic test_data_independence();
  int fmt[DI_OCCASIONS] = '{FMT_C0, FMT_A1, FMT_A2, FMT_0, FMT_A2, FMT_B2, FMT_C2, FMT_B1,
                            FMT_C0};
  int scs[DI_OCCASIONS] = '{SCS_30K, SCS_30K, SCS_15K, SCS_1K25, SCS_30K, SCS_30K, SCS_30K,
                            SCS_30K, SCS_15K};
  int lcode[DI_OCCASIONS] = '{L_139, L_139, L_139, L_839, L_571, L_139, L_139, L_139, L_1151};
  int wide[DI_OCCASIONS] = '{0, 0, 0, 0, 1, 0, 0, 0, 0};
  int fdm_log2[DI_OCCASIONS] = '{3, 2, 1, 0, 1, 0, 3, 0, 0};
  int smask[DI_OCCASIONS] = '{'hFF, 'h0F, 'hF0, 'h33, 'h3C, 'h81, 'h55, 'h01, 'h0F};
  int root[DI_OCCASIONS] = '{37, 11, 70, 129, 100, 5, 61, 23, 300};
  int ncs[DI_OCCASIONS] = '{8, 2, 8, 13, 8, 2, 4, 0, 17};
  int alias_every[DI_OCCASIONS] = '{0, 4, 0, 1, 0, 0, 0, 0, 0};
  ipr_tb_occ occs[DI_RUNS][DI_OCCASIONS];
  longint response[DI_RUNS][$];
  int ndet[DI_RUNS][$];
  int detections[DI_RUNS];
  int clips[DI_RUNS];
  int records = 0;
  int differ = 0;
  int one_root_records = 0;
  int one_root_detections = 0;

  env.test_name = "data_independence";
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

    // a register read cut by the reset would answer with an error
    env.watchdog_cycles = env.cycle + 1_000_000;
    env.consumer_on = 0;
    while (env.consumer_busy) @(posedge env.clk);
    env.bring_up(SFN0, 0, 6, 6);
    env.consumer_period = 300;
    ipr_gen_reset(41 + run);
    ipr_gen_set_noise(-30.0);
    if (run == DI_CLIPPED) ipr_gen_set_gain(24.0);
    first_log = env.mem.log.size();
    first_detections = env.detections;
    first_clips = ipr_gen_clip_count();
    reference = env.rx.time_of_cycle(env.cycle) + 4000;

    for (int n = 0; n < DI_OCCASIONS; n++) begin
      env.make_occasion(desc, fmt[n], scs[n], lcode[n], wide[n], fdm_log2[n], smask[n],
                        'hD000 + n, SFN0, 0, 0, 0, root[n], ncs[n], 64);
      if (alias_every[n] != 0) di_alias(desc, alias_every[n]);
      while (!place_tight(desc, slot, reference, scs[n])) slot++;
      reference = order_reference(desc);
      slot = env.rx.slot_of_time(reference, 62);
      if (run != DI_NOISE) di_strong_ues(desc);
      env.push(desc, occs[run][n]);
    end
    env.publish();
    env.watchdog_cycles = occs[run][DI_OCCASIONS-1].last_cycle + 400_000;
    env.drain(occs[run][DI_OCCASIONS-1].last_cycle + 300_000 - env.cycle);

    // B response of every record from the occasion's last sample
    for (int n = 0; n < DI_OCCASIONS; n++) begin
      if (occs[run][n].reason != R_ACCEPT)
        env.fail($sformatf("%s run: occasion %0d %s, model bound %0d", di_kind_name(run), n,
                           reason_name(occs[run][n].reason), occs[run][n].bound));
      for (int f = 0; f < occs[run][n].fdm; f++) begin
        int k = first_log + response[run].size();
        if (k >= env.mem.log.size()) begin
          env.fail($sformatf("%s run: record %0d of occasion %0d missing", di_kind_name(run), f,
                             n));
          response[run].push_back(-1);
          ndet[run].push_back(0);
          continue;
        end
        response[run].push_back(env.mem.log[k].b_cycle - occs[run][n].last_cycle);
        ndet[run].push_back(int'(env.mem.log[k].beats[0][22:16]));
      end
    end
    detections[run] = env.detections - first_detections;
    clips[run] = ipr_gen_clip_count() - first_clips;
    env.check_counter(REG_CNT_ACCEPT, DI_OCCASIONS, "CNT_ACCEPT");
    env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
    $display("data_independence: %s run, %0d records, %0d detections, %0d values clipped",
             di_kind_name(run), response[run].size(), detections[run], clips[run]);
  end

  // the stimulus is what the runs are named after; at L = 139, 64 peaks in one profile lift
  // the noise estimate over them, so only the longer sequences can show many detections
  for (int n = 0, i = 0; n < DI_OCCASIONS; n++) begin
    for (int f = 0; f < occs[0][n].fdm; f++, i++) begin
      if (ipr_desc_field(occs[0][n].desc, "NROOT") != 1 || lcode[n] == L_139) continue;
      one_root_records++;
      one_root_detections += ndet[DI_STRONG][i];
    end
  end
  if (one_root_detections < 32 * one_root_records)
    env.fail($sformatf("testbench: %0d detections in %0d long one-root records of the strong run",
                       one_root_detections, one_root_records));
  if (clips[DI_CLIPPED] < 1_000_000)
    env.fail($sformatf("testbench: %0d values clipped in the clipped run", clips[DI_CLIPPED]));

  // the same cycle in every run
  for (int n = 0, i = 0; n < DI_OCCASIONS; n++) begin
    for (int f = 0; f < occs[0][n].fdm; f++, i++) begin
      records++;
      if (response[DI_NOISE][i] == response[DI_STRONG][i] &&
          response[DI_NOISE][i] == response[DI_CLIPPED][i])
        continue;
      differ++;
      env.fail($sformatf({"occasion %0d (%s at %s, L %0d, FDM %0d, SMASK %h, %0d roots) fo %0d: ",
                          "B response %0d, %0d and %0d clocks after the last sample, NDET %0d, ",
                          "%0d and %0d, on noise, strong preambles and clipped input"}, n,
                         format_name(fmt[n]), scs_text(scs[n]), length_of(lcode[n]),
                         occs[0][n].fdm, smask[n], ipr_desc_field(occs[0][n].desc, "NROOT"), f,
                         response[DI_NOISE][i], response[DI_STRONG][i], response[DI_CLIPPED][i],
                         ndet[DI_NOISE][i], ndet[DI_STRONG][i], ndet[DI_CLIPPED][i]));
    end
  end
  $display("MEASURE data_independence %0d records, %0d with a data-dependent response time",
           records, differ);
  env.report_end();
endtask
