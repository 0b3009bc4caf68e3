module ipr_det_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         pf_valid,
    input logic         pf_ready,
    input logic [3:0]   pf_tag,
    input logic [2:0]   pf_fo,
    input logic [5:0]   pf_root,
    input logic [11:0]  pf_base,
    input logic [3:0]   pf_log2n,
    input logic         pf_last,
    input logic         pf_pass,
    input logic         pf_done,
    input logic         pb_rd_en,
    input logic         pt_rd_en,
    input logic         dr_valid,
    input logic [3:0]   dr_tag,
    input logic [2:0]   dr_fo,
    input logic [5:0]   dr_pre,
    input logic         dr_detect,
    input logic [23:0]  dr_delay,
    input logic [31:0]  dr_power,
    input logic         dr_fo_valid,
    input logic [3:0]   dr_fo_tag,
    input logic [2:0]   dr_fo_index,
    input logic         dr_occ_done,
    input logic [3:0]   dr_occ_tag
);

  int accepted;
  int finished;
  int next_pre;
  int fo_seen;
  logic [3:0] fo_tag;

  // profile handshake
  a_pf_hold: assert property (@(posedge clk) disable iff (!rst_n)
      pf_valid && !pf_ready |=> pf_valid && $stable({pf_tag, pf_fo, pf_root, pf_base, pf_log2n, pf_last, pf_pass}))
    else $error("profile announcement changed while waiting");

  a_pf_reset: assert property (@(posedge clk) !rst_n |=> !pf_done && !pb_rd_en && !dr_valid && !dr_fo_valid && !dr_occ_done)
    else $error("detector output active right after reset");

  // one pf_done per accepted profile, reads only while a profile is held
  always @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 0;
      finished <= 0;
    end else begin
      accepted <= accepted + (pf_valid && pf_ready);
      finished <= finished + pf_done;
      if (pf_done) begin
        a_done_order: assert (finished < accepted)
        else $error("pf_done without an accepted profile");
      end
      if (pb_rd_en) begin
        a_read_held: assert (finished < accepted)
        else $error("profile read after its pf_done");
      end
    end
  end

  // result order: preambles in order, the occasion's line after them, done last
  a_dr_exclusive: assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({dr_valid, dr_fo_valid, dr_occ_done}))
    else $error("two result strobes in one cycle");

  always @(posedge clk) begin
    if (!rst_n) begin
      next_pre <= 0;
      fo_seen  <= 0;
    end else begin
      if (dr_valid) begin
        a_pre_order: assert (dr_pre == next_pre)
        else $error("result for preamble %0d, expected %0d", dr_pre, next_pre);
        if (next_pre > 0) begin
          a_pre_tag: assert (dr_tag == fo_tag)
          else $error("tag changed inside a frequency occasion");
        end
        fo_tag   <= dr_tag;
        next_pre <= next_pre + 1;
      end
      if (dr_fo_valid) begin
        if (next_pre > 0) begin
          a_fo_tag: assert (dr_fo_tag == fo_tag)
          else $error("frequency occasion line of another tag");
        end
        next_pre <= 0;
        fo_seen  <= fo_seen + 1;
      end
      if (dr_occ_done) begin
        a_occ_after_fo: assert (next_pre == 0 && fo_seen > 0)
        else $error("occasion done before its frequency occasion lines");
        fo_seen <= 0;
      end
    end
  end

endmodule
