module ipr_tb_top
  import ipr_tb_pkg::*;
#(
    parameter string ONLY = ""
);

  ipr_tb_env env ();

  `include "ipr_t_main_path.svh"
  `include "ipr_t_c0_l14.svh"
  `include "ipr_t_commit.svh"
  `include "ipr_t_report_stall.svh"
  `include "ipr_t_hard_reset.svh"
  `include "ipr_t_soft_reset.svh"
  `include "ipr_t_desc_error.svh"
  `include "ipr_t_write_error.svh"
  `include "ipr_t_reject.svh"
  `include "ipr_t_random.svh"
  `include "ipr_t_layouts.svh"
  `include "ipr_t_stream.svh"
  `include "ipr_t_sfn_jump.svh"
  `include "ipr_t_latency_short.svh"
  `include "ipr_t_latency_long.svh"
  `include "ipr_t_random_modes.svh"
  `include "ipr_t_window_edge.svh"
  `include "ipr_t_zone_end.svh"
  `include "ipr_t_gap_shift.svh"
  `include "ipr_t_ncs_zero.svh"
  `include "ipr_t_near_far.svh"
  `include "ipr_t_near_shift.svh"
  `include "ipr_t_full_scale.svh"
  `include "ipr_t_desc_change.svh"
  `include "ipr_t_alias.svh"
  `include "ipr_t_strobe_off.svh"
  `include "ipr_t_jump_schedule.svh"
  `include "ipr_t_size_change.svh"
  `include "ipr_t_jump_inflight.svh"
  `include "ipr_t_many_windows.svh"
  `include "ipr_t_lat_set.svh"
  `include "ipr_t_data_independence.svh"
  `include "ipr_t_data_independence_wide.svh"
  `include "ipr_t_data_independence_long.svh"
  `include "ipr_t_sic_skirt.svh"
  `include "ipr_t_sic_shift.svh"
  `include "ipr_t_sic_gamma.svh"
  `include "ipr_t_sic_store_halves.svh"
  `include "ipr_t_sic_near_far.svh"
  `include "ipr_t_sic_k_change.svh"
  `include "ipr_t_sic_stream_gap.svh"
  `include "ipr_t_sic_reset.svh"
  `include "ipr_t_sic_full_scale.svh"
  `include "ipr_t_sic_random.svh"
  `include "ipr_t_sic_latency_long.svh"
  `include "ipr_t_sic_latency_short.svh"
  `include "ipr_t_sic_data_independence.svh"
  `include "ipr_t_first_slot.svh"
  `include "ipr_t_slot_slip.svh"
  `include "ipr_t_slip_freed.svh"
  `include "ipr_t_slip_all_late.svh"
  `include "ipr_t_slip_late_early.svh"
  `include "ipr_t_qreset_offer.svh"

  // the runner names the test in +IPR_TEST
  int selections = 0;

  function automatic bit selected(string name);
    string wanted;
    if (!$value$plusargs("IPR_TEST=%s", wanted)) wanted = "";
    if (wanted == name) selections++;
    return wanted == name;
  endfunction

  // one initial block a test, because Verilator inlines a task into its caller, and a single
  // caller of every test became one C++ function too large to compile
  //
  // a model built with ONLY set holds that one test, which makes a smaller build
  if (ONLY == "" || ONLY == "top_main_path") begin : g_top_main_path
    initial if (selected("top_main_path")) test_main_path(SFN0);
  end
  if (ONLY == "" || ONLY == "top_sfn_wrap") begin : g_top_sfn_wrap
    initial if (selected("top_sfn_wrap")) test_main_path(0);
  end
  if (ONLY == "" || ONLY == "top_c0_l14") begin : g_top_c0_l14
    initial if (selected("top_c0_l14")) test_c0_l14();
  end
  if (ONLY == "" || ONLY == "top_commit") begin : g_top_commit
    initial if (selected("top_commit")) test_commit();
  end
  if (ONLY == "" || ONLY == "top_report_stall") begin : g_top_report_stall
    initial if (selected("top_report_stall")) test_report_stall();
  end
  if (ONLY == "" || ONLY == "top_hard_reset") begin : g_top_hard_reset
    initial if (selected("top_hard_reset")) test_hard_reset();
  end
  if (ONLY == "" || ONLY == "top_soft_reset") begin : g_top_soft_reset
    initial if (selected("top_soft_reset")) test_soft_reset();
  end
  if (ONLY == "" || ONLY == "top_desc_error") begin : g_top_desc_error
    initial if (selected("top_desc_error")) test_desc_error();
  end
  if (ONLY == "" || ONLY == "top_write_error") begin : g_top_write_error
    initial if (selected("top_write_error")) test_write_error();
  end
  if (ONLY == "" || ONLY == "top_reject") begin : g_top_reject
    initial if (selected("top_reject")) test_reject();
  end
  if (ONLY == "" || ONLY == "top_random_1") begin : g_top_random_1
    initial if (selected("top_random_1")) test_random();
  end
  if (ONLY == "" || ONLY == "top_random_2") begin : g_top_random_2
    initial if (selected("top_random_2")) test_random();
  end
  if (ONLY == "" || ONLY == "top_random_3") begin : g_top_random_3
    initial if (selected("top_random_3")) test_random();
  end
  if (ONLY == "" || ONLY == "top_layouts") begin : g_top_layouts
    initial if (selected("top_layouts")) test_layouts();
  end
  if (ONLY == "" || ONLY == "top_stream_gap") begin : g_top_stream_gap
    initial if (selected("top_stream_gap")) test_stream(env.rx.INJ_GAP);
  end
  if (ONLY == "" || ONLY == "top_stream_overflow") begin : g_top_stream_overflow
    initial if (selected("top_stream_overflow")) test_stream(env.rx.INJ_OVERFLOW);
  end
  if (ONLY == "" || ONLY == "top_stream_slip") begin : g_top_stream_slip
    initial if (selected("top_stream_slip")) test_stream(env.rx.INJ_SLIP);
  end
  if (ONLY == "" || ONLY == "top_sfn_jump") begin : g_top_sfn_jump
    initial if (selected("top_sfn_jump")) test_sfn_jump();
  end
  if (ONLY == "" || ONLY == "top_latency_short") begin : g_top_latency_short
    initial if (selected("top_latency_short")) test_latency_short();
  end
  if (ONLY == "" || ONLY == "top_latency_long") begin : g_top_latency_long
    initial if (selected("top_latency_long")) test_latency_long();
  end
  if (ONLY == "" || ONLY == "top_random_modes_1") begin : g_top_random_modes_1
    initial if (selected("top_random_modes_1")) test_random_modes(1);
  end
  if (ONLY == "" || ONLY == "top_random_modes_2") begin : g_top_random_modes_2
    initial if (selected("top_random_modes_2")) test_random_modes(2);
  end
  if (ONLY == "" || ONLY == "top_random_modes_3") begin : g_top_random_modes_3
    initial if (selected("top_random_modes_3")) test_random_modes(3);
  end
  if (ONLY == "" || ONLY == "top_random_modes_4") begin : g_top_random_modes_4
    initial if (selected("top_random_modes_4")) test_random_modes(4);
  end
  if (ONLY == "" || ONLY == "top_window_edge") begin : g_top_window_edge
    initial if (selected("top_window_edge")) test_window_edge();
  end
  if (ONLY == "" || ONLY == "top_zone_end") begin : g_top_zone_end
    initial if (selected("top_zone_end")) test_zone_end();
  end
  if (ONLY == "" || ONLY == "top_gap_shift") begin : g_top_gap_shift
    initial if (selected("top_gap_shift")) test_gap_shift();
  end
  if (ONLY == "" || ONLY == "top_ncs_zero") begin : g_top_ncs_zero
    initial if (selected("top_ncs_zero")) test_ncs_zero();
  end
  if (ONLY == "" || ONLY == "top_near_far") begin : g_top_near_far
    initial if (selected("top_near_far")) test_near_far();
  end
  if (ONLY == "" || ONLY == "top_near_shift") begin : g_top_near_shift
    initial if (selected("top_near_shift")) test_near_shift();
  end
  if (ONLY == "" || ONLY == "top_full_scale") begin : g_top_full_scale
    initial if (selected("top_full_scale")) test_full_scale();
  end
  if (ONLY == "" || ONLY == "top_desc_change") begin : g_top_desc_change
    initial if (selected("top_desc_change")) test_desc_change();
  end
  if (ONLY == "" || ONLY == "top_alias") begin : g_top_alias
    initial if (selected("top_alias")) test_alias();
  end
  if (ONLY == "" || ONLY == "top_many_windows") begin : g_top_many_windows
    initial if (selected("top_many_windows")) test_many_windows();
  end
  if (ONLY == "" || ONLY == "top_strobe_off") begin : g_top_strobe_off
    initial if (selected("top_strobe_off")) test_strobe_off();
  end
  if (ONLY == "" || ONLY == "top_jump_schedule") begin : g_top_jump_schedule
    initial if (selected("top_jump_schedule")) test_jump_schedule();
  end
  if (ONLY == "" || ONLY == "top_size_change") begin : g_top_size_change
    initial if (selected("top_size_change")) test_size_change();
  end
  if (ONLY == "" || ONLY == "top_jump_inflight") begin : g_top_jump_inflight
    initial if (selected("top_jump_inflight")) test_jump_inflight();
  end
  if (ONLY == "" || ONLY == "top_lat_a1_15k") begin : g_top_lat_a1_15k
    initial if (selected("top_lat_a1_15k")) test_lat_set(FMT_A1, SCS_15K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_a1_30k") begin : g_top_lat_a1_30k
    initial if (selected("top_lat_a1_30k")) test_lat_set(FMT_A1, SCS_30K, 48);
  end
  if (ONLY == "" || ONLY == "top_lat_a2_15k") begin : g_top_lat_a2_15k
    initial if (selected("top_lat_a2_15k")) test_lat_set(FMT_A2, SCS_15K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_a2_30k") begin : g_top_lat_a2_30k
    initial if (selected("top_lat_a2_30k")) test_lat_set(FMT_A2, SCS_30K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_a3_15k") begin : g_top_lat_a3_15k
    initial if (selected("top_lat_a3_15k")) test_lat_set(FMT_A3, SCS_15K, 16);
  end
  if (ONLY == "" || ONLY == "top_lat_a3_30k") begin : g_top_lat_a3_30k
    initial if (selected("top_lat_a3_30k")) test_lat_set(FMT_A3, SCS_30K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_b1_15k") begin : g_top_lat_b1_15k
    initial if (selected("top_lat_b1_15k")) test_lat_set(FMT_B1, SCS_15K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_b1_30k") begin : g_top_lat_b1_30k
    initial if (selected("top_lat_b1_30k")) test_lat_set(FMT_B1, SCS_30K, 48);
  end
  if (ONLY == "" || ONLY == "top_lat_b4_15k") begin : g_top_lat_b4_15k
    initial if (selected("top_lat_b4_15k")) test_lat_set(FMT_B4, SCS_15K, 8);
  end
  if (ONLY == "" || ONLY == "top_lat_b4_30k") begin : g_top_lat_b4_30k
    initial if (selected("top_lat_b4_30k")) test_lat_set(FMT_B4, SCS_30K, 16);
  end
  if (ONLY == "" || ONLY == "top_lat_c0_15k") begin : g_top_lat_c0_15k
    initial if (selected("top_lat_c0_15k")) test_lat_set(FMT_C0, SCS_15K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_c0_30k") begin : g_top_lat_c0_30k
    initial if (selected("top_lat_c0_30k")) test_lat_set(FMT_C0, SCS_30K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_c2_15k") begin : g_top_lat_c2_15k
    initial if (selected("top_lat_c2_15k")) test_lat_set(FMT_C2, SCS_15K, 20);
  end
  if (ONLY == "" || ONLY == "top_lat_c2_30k") begin : g_top_lat_c2_30k
    initial if (selected("top_lat_c2_30k")) test_lat_set(FMT_C2, SCS_30K, 20);
  end
  if (ONLY == "" || ONLY == "top_data_independence") begin : g_top_data_independence
    initial if (selected("top_data_independence")) test_data_independence();
  end
  if (ONLY == "" || ONLY == "top_data_independence_wide") begin : g_top_data_independence_wide
    initial if (selected("top_data_independence_wide")) test_data_independence_wide();
  end
  if (ONLY == "" || ONLY == "top_data_independence_long") begin : g_top_data_independence_long
    initial if (selected("top_data_independence_long")) test_data_independence_long();
  end
  if (ONLY == "" || ONLY == "top_sic_skirt") begin : g_top_sic_skirt
    initial if (selected("top_sic_skirt")) test_sic_skirt();
  end
  if (ONLY == "" || ONLY == "top_sic_shift") begin : g_top_sic_shift
    initial if (selected("top_sic_shift")) test_sic_shift();
  end
  if (ONLY == "" || ONLY == "top_sic_gamma") begin : g_top_sic_gamma
    initial if (selected("top_sic_gamma")) test_sic_gamma();
  end
  if (ONLY == "" || ONLY == "top_sic_store_halves") begin : g_top_sic_store_halves
    initial if (selected("top_sic_store_halves")) test_sic_store_halves();
  end
  if (ONLY == "" || ONLY == "top_sic_near_far") begin : g_top_sic_near_far
    initial if (selected("top_sic_near_far")) test_sic_near_far();
  end
  if (ONLY == "" || ONLY == "top_sic_k_change") begin : g_top_sic_k_change
    initial if (selected("top_sic_k_change")) test_sic_k_change();
  end
  if (ONLY == "" || ONLY == "top_sic_stream_gap") begin : g_top_sic_stream_gap
    initial if (selected("top_sic_stream_gap")) test_sic_stream_gap();
  end
  if (ONLY == "" || ONLY == "top_sic_soft_reset") begin : g_top_sic_soft_reset
    initial if (selected("top_sic_soft_reset")) test_sic_reset(1);
  end
  if (ONLY == "" || ONLY == "top_sic_hard_reset") begin : g_top_sic_hard_reset
    initial if (selected("top_sic_hard_reset")) test_sic_reset(0);
  end
  if (ONLY == "" || ONLY == "top_sic_full_scale") begin : g_top_sic_full_scale
    initial if (selected("top_sic_full_scale")) test_sic_full_scale();
  end
  if (ONLY == "" || ONLY == "top_sic_random_1") begin : g_top_sic_random_1
    initial if (selected("top_sic_random_1")) test_sic_random();
  end
  if (ONLY == "" || ONLY == "top_sic_random_2") begin : g_top_sic_random_2
    initial if (selected("top_sic_random_2")) test_sic_random();
  end
  if (ONLY == "" || ONLY == "top_sic_random_3") begin : g_top_sic_random_3
    initial if (selected("top_sic_random_3")) test_sic_random();
  end
  if (ONLY == "" || ONLY == "top_sic_latency_long") begin : g_top_sic_latency_long
    initial if (selected("top_sic_latency_long")) test_sic_latency_long();
  end
  if (ONLY == "" || ONLY == "top_sic_latency_short") begin : g_top_sic_latency_short
    initial if (selected("top_sic_latency_short")) test_sic_latency_short();
  end
  if (ONLY == "" || ONLY == "top_sic_data_independence") begin : g_top_sic_data_independence
    initial if (selected("top_sic_data_independence")) test_sic_data_independence();
  end
  if (ONLY == "" || ONLY == "top_first_slot") begin : g_top_first_slot
    initial if (selected("top_first_slot")) test_first_slot(0, 0);
  end
  if (ONLY == "" || ONLY == "top_first_slot_early") begin : g_top_first_slot_early
    initial if (selected("top_first_slot_early")) test_first_slot(0, -8);
  end
  if (ONLY == "" || ONLY == "top_first_slot_late") begin : g_top_first_slot_late
    initial if (selected("top_first_slot_late")) test_first_slot(0, 8);
  end
  if (ONLY == "" || ONLY == "top_first_slot_running") begin : g_top_first_slot_running
    initial if (selected("top_first_slot_running")) test_first_slot(2000, 0);
  end
  if (ONLY == "" || ONLY == "top_first_slot_soft_reset") begin : g_top_first_slot_soft_reset
    initial if (selected("top_first_slot_soft_reset")) test_first_slot_soft_reset();
  end
  if (ONLY == "" || ONLY == "top_slip_late") begin : g_top_slip_late
    initial if (selected("top_slip_late")) test_slot_slip(3);
  end
  if (ONLY == "" || ONLY == "top_slip_early") begin : g_top_slip_early
    initial if (selected("top_slip_early")) test_slot_slip(-3);
  end
  if (ONLY == "" || ONLY == "top_slip_freed") begin : g_top_slip_freed
    initial if (selected("top_slip_freed")) test_slip_freed();
  end
  if (ONLY == "" || ONLY == "top_slip_all_late") begin : g_top_slip_all_late
    initial if (selected("top_slip_all_late")) test_slip_all_late();
  end
  if (ONLY == "" || ONLY == "top_slip_late_early") begin : g_top_slip_late_early
    initial if (selected("top_slip_late_early")) test_slip_late_early();
  end
  if (ONLY == "" || ONLY == "top_qreset_offer") begin : g_top_qreset_offer
    initial if (selected("top_qreset_offer")) test_qreset_offer();
  end

  initial begin
    string wanted;
    #1;
    if (selections != 1) begin
      if (!$value$plusargs("IPR_TEST=%s", wanted)) wanted = "";
      $error("no top-level test named '%s' (+IPR_TEST)", wanted);
      $display("TEST FAILED");
      $finish;
    end
  end
endmodule
