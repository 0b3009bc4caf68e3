module ipr_tb_top;
  import ipr_tb_pkg::*;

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
  `include "ipr_t_ncs_zero.svh"
  `include "ipr_t_near_far.svh"
  `include "ipr_t_full_scale.svh"
  `include "ipr_t_desc_change.svh"
  `include "ipr_t_alias.svh"
  `include "ipr_t_strobe_off.svh"
  `include "ipr_t_jump_schedule.svh"
  `include "ipr_t_size_change.svh"

  // the runner names the test in +IPR_TEST
  initial begin
    string name;
    if (!$value$plusargs("IPR_TEST=%s", name)) name = "";
    case (name)
      "top_main_path": test_main_path(SFN0);
      "top_sfn_wrap": test_main_path(0);
      "top_c0_l14": test_c0_l14();
      "top_commit": test_commit();
      "top_report_stall": test_report_stall();
      "top_hard_reset": test_hard_reset();
      "top_soft_reset": test_soft_reset();
      "top_desc_error": test_desc_error();
      "top_write_error": test_write_error();
      "top_reject": test_reject();
      "top_random_1", "top_random_2", "top_random_3": test_random();
      "top_layouts": test_layouts();
      "top_stream_gap": test_stream(env.rx.INJ_GAP);
      "top_stream_overflow": test_stream(env.rx.INJ_OVERFLOW);
      "top_stream_slip": test_stream(env.rx.INJ_SLIP);
      "top_sfn_jump": test_sfn_jump();
      "top_latency_short": test_latency_short();
      "top_latency_long": test_latency_long();
      "top_random_modes_1": test_random_modes(1);
      "top_random_modes_2": test_random_modes(2);
      "top_random_modes_3": test_random_modes(3);
      "top_random_modes_4": test_random_modes(4);
      "top_window_edge": test_window_edge();
      "top_ncs_zero": test_ncs_zero();
      "top_near_far": test_near_far();
      "top_full_scale": test_full_scale();
      "top_desc_change": test_desc_change();
      "top_alias": test_alias();
      "top_strobe_off": test_strobe_off();
      "top_jump_schedule": test_jump_schedule();
      "top_size_change": test_size_change();
      default: begin
        $error("no top-level test named '%s' (+IPR_TEST)", name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
  end
endmodule
