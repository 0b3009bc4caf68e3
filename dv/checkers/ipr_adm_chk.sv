`include "ipr_defs.vh"

module ipr_adm_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   soft_stop,
    input logic                   desc_valid,
    input logic                   desc_ready,
    input logic [`IPR_AXI_DW-1:0] desc_data,
    input logic                   desc_last,
    input logic [           15:0] desc_index,
    input logic                   tok_valid,
    input logic                   tok_ready,
    input logic [  `IPR_TK_W-1:0] tok_data,
    input logic                   arm_valid,
    input logic                   arm_ready,
    input logic                   ctx_wr,
    input logic                   rt_we,
    input logic                   pt_we,
    input logic                   ev_accept,
    input logic                   ev_reject,
    input logic                   adm_idle,
    input logic                   queue_reset
);

  wire accept_push = tok_valid && tok_data[`IPR_TK_ACCEPT];
  wire reject_push = tok_valid && !tok_data[`IPR_TK_ACCEPT];

  // descriptors in and tokens out
  int  beat;
  int  descs;
  int  tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat   <= 0;
      descs  <= 0;
      tokens <= 0;
    end else begin
      if (desc_valid && desc_ready) beat <= desc_last ? 0 : beat + 1;
      if (desc_valid && desc_ready && desc_last) descs <= descs + 1;
      if (tok_valid && tok_ready) tokens <= tokens + 1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // descriptor stream, where a queue reset withdraws an offer that admission has not
  // started in the next cycle
  wire flush = queue_reset && beat == 0;

  a_desc_hold :
  assert property (desc_valid && !desc_ready && !flush |=> desc_valid && $stable(
      desc_data
  ) && $stable(
      desc_last
  ) && $stable(
      desc_index
  ));
  a_desc_flush :
  assert property (desc_valid && !desc_ready && flush |=> !desc_valid);
  a_desc_last :
  assert property (desc_valid && desc_ready |-> desc_last == (beat == 43));
  a_desc_stop :
  assert property (soft_stop |-> !desc_ready);

  // tokens and arm entries move only together with their ready
  a_tok_ready :
  assert property (tok_valid |-> tok_ready);
  a_arm_ready :
  assert property (arm_valid |-> arm_ready);
  a_arm_with_accept :
  assert property (arm_valid == accept_push);
  a_tok_reason :
  assert property (tok_valid |->
      (tok_data[`IPR_TK_REASON] == `IPR_RR_NONE) == tok_data[`IPR_TK_ACCEPT]);
  a_tok_reason_range :
  assert property (tok_valid |-> tok_data[`IPR_TK_REASON] <= `IPR_RR_BUDGET);

  // one token per descriptor
  a_one_token :
  assert property (tokens <= descs && descs - tokens <= 1);
  a_token_after_last :
  assert property (tok_valid |-> descs == tokens + 1);
  a_idle_settled :
  assert property (adm_idle |-> descs == tokens);

  // context and events follow the push
  a_ctx_wr :
  assert property (ctx_wr == $past(accept_push));
  a_ev_accept :
  assert property (ev_accept == $past(accept_push));
  a_ev_reject :
  assert property (ev_reject == $past(reject_push));
  a_table_port :
  assert property (!(rt_we && pt_we));
  a_table_before_wr :
  assert property (ctx_wr |-> !rt_we && !pt_we);

endmodule
