`include "ipr_defs.vh"

module ipr_formal_ends_env (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   slot_strobe,
    input logic [            9:0] slot_sfn,
    input logic [            4:0] slot_num,
    input logic                   soft_stop,
    input logic                   desc_valid,
    input logic [`IPR_AXI_DW-1:0] desc_data,
    input logic                   desc_last,
    input logic [           15:0] desc_index,
    input logic [  `IPR_SH_W-1:0] shadow_act,
    input logic                   ctx_free_valid,
    input logic [ `IPR_TAG_W-1:0] ctx_free_tag,
    input logic                   tok_ready,
    input logic [            7:0] pick_seed
);

  localparam int GW = `IPR_TAG_W;
  localparam int TW = `IPR_TIME_W;

  // time base
  logic          tm_locked;
  logic          tm_strobe;
  logic          tm_jump;
  logic          tm_round;
  logic [   1:0] tm_phase;
  logic [TW-1:0] tm_count;
  logic [   9:0] tm_sfn;
  logic [   4:0] tm_slot;
  logic [  15:0] tm_sample;
  logic [  20:0] tm_fsample;
  logic          ev_strobe_err;

  // admission to arm queue
  logic          arm_valid;
  logic          arm_ready;
  logic [GW-1:0] arm_tag;
  logic [TW-1:0] arm_time;
  logic          arm_fire;
  logic [GW-1:0] arm_fire_tag;
  logic          cancel_valid;
  logic [GW-1:0] cancel_tag;
  logic [   3:0] cancel_reason;

  // unused admission outputs
  logic                   desc_ready;
  logic                   ctx_wr;
  logic [         GW-1:0] ctx_tag;
  logic [ `IPR_CX_W-1:0]  ctx_hdr;
  logic                   rt_we;
  logic [            9:0] rt_addr;
  logic [           15:0] rt_data;
  logic                   pt_we;
  logic [            9:0] pt_addr;
  logic [ `IPR_PT_W-1:0]  pt_data;
  logic                   tok_valid;
  logic [ `IPR_TK_W-1:0]  tok_data;
  logic                   ev_accept;
  logic                   ev_reject;
  logic                   adm_idle;

  ipr_slot_timer timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_strobe  (slot_strobe),
      .slot_sfn     (slot_sfn),
      .slot_num     (slot_num),
      .tm_locked    (tm_locked),
      .tm_strobe    (tm_strobe),
      .tm_jump      (tm_jump),
      .tm_round     (tm_round),
      .tm_phase     (tm_phase),
      .tm_count     (tm_count),
      .tm_sfn       (tm_sfn),
      .tm_slot      (tm_slot),
      .tm_sample    (tm_sample),
      .tm_fsample   (tm_fsample),
      .ev_strobe_err(ev_strobe_err),
      .arm_valid    (arm_valid),
      .arm_ready    (arm_ready),
      .arm_tag      (arm_tag),
      .arm_time     (arm_time),
      .arm_fire     (arm_fire),
      .arm_fire_tag (arm_fire_tag),
      .cancel_valid (cancel_valid),
      .cancel_tag   (cancel_tag),
      .cancel_reason(cancel_reason)
  );

  ipr_admission adm (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_stop     (soft_stop),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_data     (desc_data),
      .desc_last     (desc_last),
      .desc_index    (desc_index),
      .shadow_act    (shadow_act),
      .tm_locked     (tm_locked),
      .tm_jump       (tm_jump),
      .tm_count      (tm_count),
      .tm_sfn        (tm_sfn),
      .tm_fsample    (tm_fsample),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_tag  (ctx_free_tag),
      .ctx_wr        (ctx_wr),
      .ctx_tag       (ctx_tag),
      .ctx_hdr       (ctx_hdr),
      .rt_we         (rt_we),
      .rt_addr       (rt_addr),
      .rt_data       (rt_data),
      .pt_we         (pt_we),
      .pt_addr       (pt_addr),
      .pt_data       (pt_data),
      .tok_valid     (tok_valid),
      .tok_ready     (tok_ready),
      .tok_data      (tok_data),
      .arm_valid     (arm_valid),
      .arm_ready     (arm_ready),
      .arm_tag       (arm_tag),
      .arm_time      (arm_time),
      .arm_fire      (arm_fire),
      .cancel_valid  (cancel_valid),
      .ev_accept     (ev_accept),
      .ev_reject     (ev_reject),
      .adm_idle      (adm_idle)
  );

  // reset first, then at any time
  logic started = 1'b0;
  logic live_reg = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    live_reg <= rst_n && started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // a free value taken in the first cycle and held
  logic [7:0] pick;

  always @(posedge clk) begin
    if (!started) pick <= pick_seed;
  end

  // one occasion of arbitrary position is followed from its push to its exit
  logic [7:0] pushed_reg;
  logic [7:0] exits_reg;
  logic [GW-1:0] picked_tag_reg;
  logic [TW-1:0] picked_end_reg;
  logic fired_reg;
  logic [1:0] picked_age_reg;

  wire push = arm_valid && arm_ready;
  wire exit_now = arm_fire || cancel_valid;
  wire [7:0] held = pushed_reg - exits_reg;
  wire [7:0] pick_ahead = pick - exits_reg;
  wire pick_exit = exit_now && (pick_ahead == 8'd0);
  wire pick_inside = (pick_ahead < held) && !pick_exit;
  wire pick_push = push && (pushed_reg == pick);
  wire [7:0] pick_inside_ahead = pick_ahead - {7'd0, exit_now};

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg <= 8'd0;
      exits_reg  <= 8'd0;
      fired_reg  <= 1'b0;
      picked_age_reg <= 2'd3;
    end else begin
      if (push) pushed_reg <= pushed_reg + 8'd1;
      if (exit_now) exits_reg <= exits_reg + 8'd1;
      fired_reg <= pick_exit && arm_fire;
      if (pick_push) picked_age_reg <= 2'd0;
      else if (picked_age_reg != 2'd3) picked_age_reg <= picked_age_reg + 2'd1;
      if (pick_push) begin
        picked_tag_reg <= arm_tag;
        picked_end_reg <= adm.occ_order_end;
      end
    end
  end

  // queue of ends against the arm queue
  wire [4:0] end_fill = adm.end_wr_reg - adm.end_rd_reg;
  wire [4:0] arm_fill = timer.u_arm_queue.wr_ptr_reg - timer.u_arm_queue.rd_ptr_reg;

  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      ae_fill : assert (end_fill <= 5'd16);
      ae_overflow : assert (!(adm.end_push && end_fill == 5'd16) || exit_now);
      ae_underflow : assert (!exit_now || end_fill != 5'd0);
      ae_one_exit : assert (!(arm_fire && cancel_valid));
      ae_fire_not_at_jump : assert (!(arm_fire && tm_jump));
      ae_fire_age : assert (!(pick_exit && arm_fire) || picked_age_reg == 2'd3);
      ae_fire_tag : assert (!(pick_exit && arm_fire) || arm_fire_tag == picked_tag_reg);
      ae_armed_end : assert (!fired_reg || adm.armed_end_reg == picked_end_reg);
    end
  end

  // induction helpers on the two sets of pointers and the followed slot
  wire [3:0] pick_slot = 4'(adm.end_rd_reg + pick_ahead[3:0]);

  always @(posedge clk) begin
    if (live_reg && rst_n) begin
      he_write : assert (adm.end_wr_reg == timer.u_arm_queue.wr_ptr_reg);
      he_read : assert (adm.end_rd_reg + {4'd0, exit_now} == timer.u_arm_queue.rd_ptr_reg);
      he_arm_fill : assert (arm_fill <= 5'd16 && (!exit_now || arm_fill <= 5'd15));
      he_held : assert ({3'd0, end_fill} == held);
      he_young : assert (!pick_inside || picked_age_reg == 2'd3 || pick_inside_ahead != 8'd0 ||
                         timer.u_arm_queue.age_reg <= picked_age_reg);
      he_slot_end : assert (!pick_inside || adm.end_mem[pick_slot] == picked_end_reg);
      he_slot_tag : assert (!pick_inside || timer.u_arm_queue.tag_mem[pick_slot] == picked_tag_reg);
      he_tag_out : assert (!pick_exit || !arm_fire || timer.u_arm_queue.arm_fire_tag == picked_tag_reg);
    end
  end

endmodule
