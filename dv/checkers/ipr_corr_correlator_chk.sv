module ipr_corr_correlator_chk #(
    parameter int TW = 4,
    parameter int DW = 18
) (
    input logic          clk,
    input logic          rst_n,
    input logic          rg_req_valid,
    input logic          rg_req_ready,
    input logic [TW-1:0] rg_req_tag,
    input logic [   5:0] rg_req_root,
    input logic [   1:0] rg_req_lcode,
    input logic          rg_valid,
    input logic          rg_ready,
    input logic          rg_last,
    input logic          core_in_valid,
    input logic          core_in_ready,
    input logic [   8:0] feed_beat_reg,
    input logic          rsv_valid,
    input logic [  31:0] rsv_mask,
    input logic [  31:0] pb_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // root requests
  a_req_hold :
  assert property (rg_req_valid && !rg_req_ready |=> rg_req_valid
                   && $stable({rg_req_tag, rg_req_root, rg_req_lcode}));

  // transform input is offered until taken
  a_core_hold :
  assert property (core_in_valid && !core_in_ready |=> core_in_valid && $stable(feed_beat_reg));

  // a profile's final storage is free when it is claimed
  a_reserve_free :
  assert property (rsv_valid |-> (rsv_mask & pb_busy) == 32'd0)
  else $error("final profile blocks %h claimed while busy %h", rsv_mask, pb_busy);

  // the generator ends every sequence with rg_last on its last beat
  int lengths[$];
  int beats;
  always @(posedge clk) begin
    if (!rst_n) begin
      lengths.delete();
      beats = 0;
    end else begin
      if (rg_req_valid && rg_req_ready) begin
        case (rg_req_lcode)
          2'd0: lengths.push_back(35);
          2'd1: lengths.push_back(143);
          2'd2: lengths.push_back(210);
          default: lengths.push_back(288);
        endcase
      end
      if (rg_valid && rg_ready) begin
        beats++;
        a_root_known : assert (lengths.size() != 0);
        if (lengths.size() != 0) begin
          a_root_last :
          assert (rg_last == (beats == lengths[0]))
          else $error("rg_last %0d on beat %0d of %0d", rg_last, beats, lengths[0]);
          if (beats == lengths[0]) begin
            void'(lengths.pop_front());
            beats = 0;
          end
        end
      end
    end
  end

endmodule

bind ipr_correlator ipr_corr_correlator_chk #(
    .TW(TW),
    .DW(DW)
) u_corr_correlator_chk (.*);

module ipr_corr_read_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] credit_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // product queue never overflows
  a_credit :
  assert property (credit_reg <= 5'd16);

endmodule

bind ipr_corr_read ipr_corr_read_chk u_corr_read_chk (.*);

module ipr_corr_seq_chk #(
    parameter int TW = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic [     2:0] seq_state_reg,
    input logic            pass_reg,
    input logic [     2:0] k_reg,
    input logic            cur_entry_reg,
    input logic [2*TW-1:0] ent_tag_reg,
    input logic            cx_sh_valid,
    input logic [  TW-1:0] cx_sh_tag,
    input logic            cx_done_valid,
    input logic [  TW-1:0] cx_done_tag,
    input logic            issue
);

  localparam logic [2:0] SEQ_RUN = 3'd3;
  localparam logic [2:0] SEQ_WAIT = 3'd4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [TW-1:0] cur_tag = ent_tag_reg[cur_entry_reg*TW+:TW];

  // the canceller works only between the two searches of the current occasion
  a_shift_between :
  assert property (cx_sh_valid |-> seq_state_reg == SEQ_WAIT && cx_sh_tag == cur_tag)
  else $error("residual shift for tag %0d outside the cancellation of tag %0d", cx_sh_tag, cur_tag);

  a_done_between :
  assert property (cx_done_valid |-> seq_state_reg == SEQ_WAIT && cx_done_tag == cur_tag)
  else $error("done for tag %0d outside the cancellation of tag %0d", cx_done_tag, cur_tag);

  // a second search belongs to an occasion with cancellation
  a_second_has_k :
  assert property (seq_state_reg == SEQ_RUN && pass_reg |-> k_reg != 3'd0);

  a_no_issue_waiting :
  assert property (seq_state_reg == SEQ_WAIT |-> !issue);

endmodule

bind ipr_corr_seq ipr_corr_seq_chk #(.TW(TW)) u_corr_seq_chk (.*);
