localparam int SIC_T_SEL = 48;
localparam int SIC_T_XG = 40;
localparam int SIC_T_XE = 64;
localparam int SIC_T_REC = 48;

localparam int SIC_RESET_LIMIT = 100_000;

// C0 at L = 139, 8 streams, 4 roots, two UEs on every frequency occasion
task automatic sic_reset_occasion(int k_slot, int l0, int fdm_log2, int k, int cookie,
                                  output ipr_tb_occ occ);
  int unsigned desc[256];
  int num = env.rx.plan_slot[k_slot];
  env.make_short(desc, FMT_C0, SCS_30K, fdm_log2, 8'hFF, cookie, env.rx.plan_sfn[k_slot],
                 num / 2, num % 2, l0, 0, -1, 37, 8, 64);
  env.set_k(desc, k);
  for (int f = 0; f < 1 << fdm_log2; f++) begin
    env.add_ue(desc, f, (7 * f + cookie) % 64, 16.0 * f, -22.0, 8'hFF);
    env.add_ue(desc, f, (7 * f + cookie + 30) % 64, 40.0, -28.0, 8'hFF);
  end
  env.push(desc, occ);
  if (occ.reason != R_ACCEPT)
    env.fail($sformatf("testbench: occasion %0d is %s", occ.dindex, reason_name(occ.reason)));
endtask

// a quarter into the cancellation phase by the bound's terms: the first search ends where the
// bound of the same occasion with K = 0 puts its detector end
function automatic longint sic_cancel_cycle(ipr_tb_occ occ, int bound0, output longint first,
                                            output longint last);
  int bits = 8;
  int words = (139 + 3) / 4 + 1;
  int gen = words - 1 > 20 + 5 * bits ? words - 1 : 20 + 5 * bits;
  int pass = gen > words ? gen : words;
  int streams = $countones(occ.smask);
  int k = ipr_desc_field(occ.desc, "K");
  int t_x = 24 + 5 * bits + occ.fdm * (pass + (streams - 1) * words + SIC_T_XG) +
      occ.fdm * k * (pass + ((streams > 2 ? streams : 2) - 1) * words + SIC_T_XG) + words +
      SIC_T_XE;
  longint d1_end = occ.last_cycle + bound0 - occ.fabric - occ.fdm * SIC_T_REC;
  first = d1_end + SIC_T_SEL;
  last = first + t_x;
  return first + t_x / 4;
endfunction

// FDM 2, accepted under the reset limits
task automatic sic_reset_traffic(int k_slot, int cookie);
  ipr_tb_occ occ;
  for (int i = 0; i < 3; i++)
    sic_reset_occasion(k_slot + i / 2, 2 + 6 * (i % 2), 1, 4 - i, cookie + i, occ);
  env.publish();
endtask

task automatic test_sic_reset(bit soft_kind);
  int unsigned desc[256];
  ipr_tb_occ occ;
  int bound0;
  longint target;
  longint first;
  longint last;
  int unsigned value;

  env.test_name = soft_kind ? "sic_soft_reset" : "sic_hard_reset";
  env.watchdog_cycles = 2_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);
  env.stage(REG_GAMMA, 'h001000);
  env.stage(REG_LIMIT_SHORT, SIC_RESET_LIMIT);
  env.commit();
  while (env.held_pending || env.commit_pending) env.wait_cycles(1000);
  env.wait_cycles(1000);

  // an FDM 8 occasion, whose cancellation phase is long, is cut, and one is queued behind it
  begin
    int k_slot = env.rx.slot_of_cycle(env.cycle) + 1;
    int num = env.rx.plan_slot[k_slot];
    env.make_short(desc, FMT_C0, SCS_30K, 3, 8'hFF, 'h5A00, env.rx.plan_sfn[k_slot], num / 2,
                   num % 2, 2, 0, -1, 37, 8, 64);
    bound0 = ipr_model_bound(desc);
    sic_reset_occasion(k_slot, 2, 3, 4, 'h5A00, occ);
    sic_reset_occasion(k_slot, 8, 3, 4, 'h5A01, occ);
    env.publish();
    target = sic_cancel_cycle(env.occs[env.occs.size()-2], bound0, first, last);
  end
  $display("%s: cancellation phase of occasion 0 by the bound from cycle %0d to %0d, reset at %0d",
           env.test_name, first, last, target);

  env.wait_until(target);
  if (soft_kind) begin
    env.soft_reset();
    env.check_gamma_values('h001000, 'h001000);
    env.rd(REG_CNT_ACCEPT, value);
    if (value != 2) env.fail($sformatf("CNT_ACCEPT %0d after soft reset", value));
    env.set_enable(1);
    env.consumer_on = 1;
  end else begin
    env.hard_reset();
    env.check_reset_values();
    env.check_gamma_values();
    env.program_rings();
    env.set_enable(1);
    env.consumer_on = 1;
  end
  env.wait_lock();

  // cancellation works after the reset
  sic_reset_traffic(env.rx.slot_of_cycle(env.cycle) + 1, 'h5A10);
  env.finish();
endtask
