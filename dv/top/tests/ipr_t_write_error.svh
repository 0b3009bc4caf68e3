task automatic test_write_error();
  int unsigned desc[256];
  ipr_tb_occ occ;

  env.test_name = "write_error";
  env.watchdog_cycles = 950_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // the second record slot answers SLVERR
  env.mem.write_error_at[env.RPT_BASE + ENTRY_BYTES] = 1;
  for (int i = 0; i < 3; i++) begin
    env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'hA00 + i, SFN0, 0, 0, 2 + 4 * i, 0, -1, 13,
                   2, 64);
    env.add_ue(desc, 0, 20 + i, 0.0, -20.0, 8'h01);
    env.push(desc, occ);
    occ.single_pre[0] = 20 + i;
  end
  env.publish();
  env.drain();

  env.check_counter(REG_CNT_WRITE_ERR, 1, "CNT_WRITE_ERR");
  env.check_counter(REG_CNT_RECORD, 3, "CNT_RECORD");
  env.expect_reg(REG_RPT_PROD, 3, 'hFFFF, "RPT_PROD");
  env.expect_reg(REG_INT_STATUS, 1 << INT_WRITE_ERR, 1 << INT_WRITE_ERR, "INT_STATUS.WRITE_ERR");
  env.report_end();
endtask
