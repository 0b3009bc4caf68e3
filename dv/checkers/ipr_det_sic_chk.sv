module ipr_det_sic_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sel_valid,
    input logic        sel_ready,
    input logic [3:0]  sel_tag,
    input logic [2:0]  sel_fo,
    input logic [1:0]  sel_slot,
    input logic        sel_hit,
    input logic [5:0]  sel_root,
    input logic [18:0] sel_pos,
    input logic        sel_last,
    input logic        keep_line,
    input logic        list_insert,
    input logic [2:0]  e_k,
    input logic [3:0]  match,
    input logic        dr_valid,
    input logic        dr_detect,
    input logic        dr_cancel,
    input logic        dr_fo_valid,
    input logic [2:0]  e_fo_k,
    input logic [31:0] dr_noise1,
    input logic [7:0]  dr_exp1
);

  // slot handshake
  a_sel_hold: assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid && !sel_ready |=> sel_valid &&
      $stable({sel_tag, sel_fo, sel_slot, sel_hit, sel_root, sel_pos, sel_last}))
    else $error("selection slot changed while waiting");

  // the kept slots must not change under the slots still being sent
  a_sel_store: assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> !keep_line)
    else $error("first-search line kept while the slots of the previous occasion are sent");

  a_list_k: assert property (@(posedge clk) disable iff (!rst_n) list_insert |-> e_k != 3'd0)
    else $error("candidate taken for an occasion with K = 0");

  // merge
  a_match_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match))
    else $error("preamble in two slots of one frequency occasion");

  a_cancel_entry: assert property (@(posedge clk) disable iff (!rst_n)
      dr_cancel |-> dr_valid && dr_detect)
    else $error("cancelled flag outside a detected entry");

  a_line_plain: assert property (@(posedge clk) disable iff (!rst_n)
      dr_fo_valid && e_fo_k == 3'd0 |-> dr_noise1 == 32'd0 && dr_exp1 == 8'd0)
    else $error("first-search noise on a line of an occasion with K = 0");

endmodule
