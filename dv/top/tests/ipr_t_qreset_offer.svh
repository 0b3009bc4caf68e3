// four invalid descriptors, then a queue reset k clocks after they are published,
// for k = 0, 1, 2 and on until every descriptor is reported for 16 values in a row
task automatic test_qreset_offer();
  int unsigned desc[256];
  ipr_tb_occ occ;
  int k = 0;
  int whole_run = 0;
  int partial = 0;
  int reported = 0;
  int outcome[5] = '{5{0}};

  env.test_name = "qreset_offer";
  env.watchdog_cycles = 2_500_000;
  env.bring_up(SFN0, 0, 3);

  // every read answered 10 clocks after its address, without gaps
  env.mem.ar_ready_pct = 100;
  env.mem.r_lat_min = 10;
  env.mem.r_lat_max = 10;
  env.mem.r_gap_pct = 0;

  while (whole_run < 16 && k < 400) begin
    int first = env.desc_prod;
    int count;
    int left;

    for (int d = 0; d < 4; d++) begin
      env.make_short(desc, FMT_C0, SCS_30K, 0, 8'h01, 'hD000 + 4 * k + d, SFN0, 1, 0, 2, 0, -1,
                     19, 2, 64);
      desc[0][23:16] = 0;
      env.push(desc, occ);
      if (occ.reason != R_INVALID)
        env.fail($sformatf("testbench: descriptor %0d is %s in the model", occ.dindex,
                           reason_name(occ.reason)));
    end
    env.publish();
    env.wait_cycles(k);
    env.wr(REG_CTRL, (1 << CTRL_ENABLE) | (1 << CTRL_QRESET));

    // records of the started descriptors, until none has come for 1,500 clocks
    do begin
      count = env.records_total;
      env.wait_cycles(1500);
    end while (env.records_total != count);

    // what is still expected must be the flushed tail of the four
    left = env.expect_occ.size();
    if (left > 4) env.fail($sformatf("k = %0d: %0d records outstanding", k, left));
    for (int i = 0; i < left && i < 4; i++)
      if (env.expect_occ[i].dindex != ((first + 4 - left + i) & 'hFFFF))
        env.fail($sformatf("k = %0d: descriptor %0d flushed while a later one was reported", k,
                           env.expect_occ[i].dindex));
    while (env.expect_occ.size() != 0) begin
      void'(env.expect_occ.pop_back());
      void'(env.expect_fo.pop_back());
    end
    env.expect_reg(REG_DESC_CONS, env.desc_prod, 'hFFFF, "DESC_CONS after QRESET");
    env.expect_reg(REG_CTRL, 1 << CTRL_ENABLE, (1 << CTRL_ENABLE) | (1 << CTRL_QRESET), "CTRL");

    if (left <= 4) outcome[4-left]++;
    reported += 4 - left;
    if (left > 0 && left < 4) partial++;
    whole_run = left == 0 ? whole_run + 1 : 0;
    k++;
  end

  $display("queue resets at k = 0 to %0d, reported 0 to 4 of four: %0d %0d %0d %0d %0d", k - 1,
           outcome[0], outcome[1], outcome[2], outcome[3], outcome[4]);
  if (whole_run < 16) env.fail("testbench: the queue reset never came after the fourth descriptor");
  if (partial == 0) env.fail("testbench: no queue reset fell between two descriptors");
  env.check_counter(REG_CNT_ACCEPT, 0, "CNT_ACCEPT");
  env.check_counter(REG_CNT_REJECT, reported, "CNT_REJECT");
  env.check_counter(REG_CNT_RECORD, reported, "CNT_RECORD");
  env.report_end();
endtask
