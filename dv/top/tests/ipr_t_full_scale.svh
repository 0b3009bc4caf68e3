// input samples at the limits of s16, stream 0
bit full_scale_on = 0;
int full_scale_limits = 0;

always @(posedge env.clk) begin
  if (full_scale_on && env.s_axis_rx_tvalid[0] && env.s_axis_rx_tready[0]) begin
    if (env.s_axis_rx_tdata[15:0] == 16'h7FFF || env.s_axis_rx_tdata[15:0] == 16'h8000 ||
        env.s_axis_rx_tdata[31:16] == 16'h7FFF || env.s_axis_rx_tdata[31:16] == 16'h8000)
      full_scale_limits++;
  end
end

task automatic full_scale_occasion(int slot, int l0, int pre, real delay, real power,
                                   int cookie, output ipr_tb_occ occ);
  int unsigned desc[256];
  env.make_short(desc, FMT_C0, SCS_30K, 0, 8'hFF, cookie, SFN0, slot / 2, slot % 2, l0, 0, -1,
                 61, 2, 64);
  env.add_ue(desc, 0, pre, delay, power, 8'hFF);
  env.push(desc, occ);
endtask

task automatic test_full_scale();
  ipr_tb_occ occ;

  full_scale_on = 1;
  env.test_name = "full_scale";
  env.watchdog_cycles = 1_000_000;
  env.bring_up();
  ipr_gen_set_noise(-40.0);

  // peaks at full scale
  full_scale_occasion(0, 4, 9, 7.0, -4.0, 'h4001, occ);
  env.expect_detection(occ, 0, 9, 7.0);

  // 10 dB over full scale, clipped hard
  full_scale_occasion(0, 10, 20, 3.0, 10.0, 'h4002, occ);
  env.expect_detection(occ, 0, 20);
  occ.others_ok = 1;

  // normal level afterwards
  full_scale_occasion(1, 4, 33, 11.0, -18.0, 'h4003, occ);
  env.expect_detection(occ, 0, 33, 11.0);
  env.publish();

  env.drain();
  $display("full_scale: %0d values clipped by the generator, %0d samples of stream 0 at the limits",
           ipr_gen_clip_count(), full_scale_limits);
  if (ipr_gen_clip_count() < 1000 || full_scale_limits < 100)
    env.fail("testbench: the input was not driven into saturation");
  env.report_end();
endtask
