// first symbol from slot k on whose arm point meets the order reference, which is the
// previous occasion's last kept sample plus its filter support plus one; long formats start
// at symbol 0 or 7
function automatic bit place_tight(ref int unsigned desc[256], input int k, input int reference,
                                   input int scs);
  int lsym, t_sym, cp_ext, seq_start, last, arm;
  for (int slot = k; slot < k + 4; slot++) begin
    int num = env.rx.plan_slot[slot];
    int sfn = env.rx.plan_sfn[slot];
    int nslot = scs == SCS_30K ? num % 2 : 0;
    int first = scs != SCS_30K && num % 2 == 1 ? 7 : 0;
    for (int l0 = first; l0 < 14; l0++) begin
      if (scs <= SCS_5K && l0 % 7 != 0) continue;
      void'(ipr_desc_set_time(desc, sfn, num / 2, nslot, l0, 0, -1));
      if (ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm) != 0) continue;
      if (ipr_time_diff(arm, reference) >= 0) return 1;
    end
  end
  return 0;
endfunction

function automatic int order_reference(int unsigned desc[256]);
  int lsym, t_sym, cp_ext, seq_start, last, arm;
  void'(ipr_occasion_times(desc, 0, lsym, t_sym, cp_ext, seq_start, last, arm));
  return last + support_of(desc) + 1;
endfunction

function automatic string scs_name(int scs);
  return scs == SCS_30K ? "30k" : "15k";
endfunction

function automatic string format_name(int fmt);
  case (fmt)
    FMT_0: return "0";
    FMT_3: return "3";
    FMT_A1: return "a1";
    FMT_A2: return "a2";
    FMT_A3: return "a3";
    FMT_B1: return "b1";
    FMT_B2: return "b2";
    FMT_B3: return "b3";
    FMT_B4: return "b4";
    FMT_C0: return "c0";
    FMT_C2: return "c2";
    default: return $sformatf("f%0d", fmt);
  endcase
endfunction

// back-to-back occasions of one format, FDM 8, 8 streams, 4 roots, random UEs
task automatic test_lat_set(int fmt, int scs, int occasions);
  int unsigned desc[256];
  ipr_tb_occ occ;
  ipr_tb_occ all[$];
  string name = $sformatf("lat_%s_%s", format_name(fmt), scs_name(scs));
  int seq_per_sample = scs == SCS_30K ? 29 : 58;
  int reference;
  int slot = 0;
  int worst_bound = 0;

  // every descriptor is pushed up front, into a ring of 64
  if (occasions > 64) env.fail("testbench: more occasions than ring entries");
  env.test_name = name;
  env.watchdog_cycles = 1_000_000;
  env.bring_up(SFN0, 0, 6, 6);
  env.consumer_period = 600;
  ipr_gen_set_noise(-30.0 - $urandom_range(15, 0));
  reference = env.rx.time_of_cycle(env.cycle) + 4000;

  for (int n = 0; n < occasions; n++) begin
    int u0 = $urandom_range(138, 1);
    env.make_short(desc, fmt, scs, 3, 'hFF, 'hA000 + n, SFN0, 0, 0, 0, 0, -1, u0, 8, 64);
    if (ipr_desc_field(desc, "NROOT") != 4)
      env.fail("testbench: preamble table does not use 4 roots");
    while (!place_tight(desc, slot, reference, scs)) slot++;
    reference = order_reference(desc);
    slot = env.rx.slot_of_time(reference, 62);

    // random UEs, some with a second path
    repeat ($urandom_range(4, 1)) begin
      int fo = $urandom_range(7, 0);
      int pre = $urandom_range(63, 0);
      real delay = $urandom_range(7 * seq_per_sample, 0);
      if (ipr_gen_add_ue(desc, fo, pre, delay, -12.0 - $urandom_range(18, 0), 0.0,
                         $urandom_range(2, 1), 'hFF) < 0)
        env.fail("testbench: UE not added");
    end

    env.push(desc, occ);
    all.push_back(occ);
  end
  env.publish();
  env.watchdog_cycles = all[occasions-1].last_cycle + 400_000;
  env.drain(all[occasions-1].last_cycle + 300_000 - env.cycle);

  // every occasion accepted within the target, nothing dropped
  foreach (all[i]) begin
    if (all[i].bound > worst_bound) worst_bound = all[i].bound;
    if (all[i].reason != R_ACCEPT)
      env.fail($sformatf("occasion %0d: %s, model bound %0d", all[i].dindex,
                         reason_name(all[i].reason), all[i].bound));
    if (all[i].bound > SHORT_TARGET)
      env.fail($sformatf("occasion %0d: model bound %0d exceeds %0d", all[i].dindex,
                         all[i].bound, SHORT_TARGET));
  end
  if (env.worst_short > SHORT_TARGET)
    env.fail($sformatf("worst record time %0d clocks exceeds %0d", env.worst_short,
                       SHORT_TARGET));
  env.check_counter(REG_CNT_ACCEPT, occasions, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, 0, "CNT_REJECT");
  env.check_counter(REG_CNT_DROP, 0, "CNT_DROP");
  env.check_counter(REG_CNT_RECORD, 8 * occasions, "CNT_RECORD");
  if (env.worst_short > 0)
    $display("MEASURE %s worst record %0d clocks, model bound %0d clocks, %0d occasions", name,
             env.worst_short, worst_bound, occasions);
  else
    $display("MEASURE %s no record of an accepted occasion, model bound %0d clocks, %0d occasions",
             name, worst_bound, occasions);
  env.report_end();
endtask
