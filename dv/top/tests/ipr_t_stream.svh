localparam int DAMAGED_STREAM = 3;

task automatic stream_occasion(int slot, int l0, int mask, int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 0, mask, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1, 41,
                 2, 64);
  env.add_ue(desc, 0, cookie % 64, 0.0, -18.0, mask);
  env.push(desc, occ);
endtask

task automatic test_stream(int kind);
  ipr_tb_occ hit;
  ipr_tb_occ other;
  ipr_tb_occ after;
  int n0;
  int slot_start;
  int next_start;
  int unsigned value;
  string names[4] = '{"", "gap", "overflow", "slip"};

  env.test_name = {"stream_", names[kind]};
  env.watchdog_cycles = 1_350_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // stream 3 fails inside the first occasion of slot 1
  stream_occasion(1, 2, 8'h09, 'hC01, hit);
  stream_occasion(1, 6, 8'h01, 'hC02, other);
  stream_occasion(2, 4, 8'h09, 'hC03, after);
  other.single_pre[0] = 'hC02 % 64;
  after.single_pre[0] = 'hC03 % 64;
  env.publish();

  slot_start = env.rx.slot_time(1);
  next_start = env.rx.slot_time(2);
  n0 = ipr_time_diff(hit.seq_start, slot_start) + 1500;
  env.rx.inject(DAMAGED_STREAM, kind, 1, n0, kind == env.rx.INJ_SLIP ? 0 : 24);
  if (kind == env.rx.INJ_SLIP) env.add_damage(1 << DAMAGED_STREAM, slot_start, slot_start + n0 + 64);
  else env.add_damage(1 << DAMAGED_STREAM, slot_start + n0 - 64, next_start + 64);

  env.drain();
  for (int s = 0; s < 8; s++) begin
    env.rd(REG_CNT_STREAM_ERR + 4 * s, value);
    if (kind != env.rx.INJ_SLIP && s == DAMAGED_STREAM && value != 1)
      env.fail($sformatf("CNT_STREAM_ERR[%0d] is %0d after one %s", s, value, names[kind]));
    if ((kind == env.rx.INJ_SLIP || s != DAMAGED_STREAM) && value != 0)
      env.fail($sformatf("CNT_STREAM_ERR[%0d] is %0d", s, value));
  end
  env.rd(REG_CNT_SLIP, value);
  if (kind == env.rx.INJ_SLIP && value < 1) env.fail("slip not counted");
  if (kind != env.rx.INJ_SLIP && value != 0) env.fail($sformatf("CNT_SLIP is %0d", value));
  if (kind == env.rx.INJ_SLIP)
    env.expect_reg(REG_INT_STATUS, 1 << INT_SLIP, 1 << INT_SLIP, "INT_STATUS.SLIP");
  else
    env.expect_reg(REG_INT_STATUS, 1 << INT_STREAM_ERR, 1 << INT_STREAM_ERR,
                   "INT_STATUS.STREAM_ERR");
  env.report_end();
endtask
