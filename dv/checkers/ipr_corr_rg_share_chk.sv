module ipr_corr_rg_share_chk #(
    parameter int TW = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic          cr_req_valid,
    input logic          cr_req_ready,
    input logic [TW-1:0] cr_req_tag,
    input logic [   5:0] cr_req_root,
    input logic [   1:0] cr_req_lcode,
    input logic          cr_valid,
    input logic          cr_ready,
    input logic          cx_req_valid,
    input logic          cx_req_ready,
    input logic [TW-1:0] cx_req_tag,
    input logic [   5:0] cx_req_root,
    input logic [   1:0] cx_req_lcode,
    input logic          cx_valid,
    input logic          cx_ready,
    input logic          rg_req_valid,
    input logic          rg_req_ready,
    input logic [TW-1:0] rg_req_tag,
    input logic [   5:0] rg_req_root,
    input logic [   1:0] rg_req_lcode,
    input logic          rg_valid,
    input logic          rg_ready,
    input logic          rg_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the generator sees a request held until it takes it
  a_req_hold :
  assert property (rg_req_valid && !rg_req_ready |=> rg_req_valid && $stable(
      {rg_req_tag, rg_req_root, rg_req_lcode}
  ));

  // a taken request is the one its requester offered
  a_cr_take :
  assert property (cr_req_valid && cr_req_ready |-> rg_req_valid && rg_req_ready
                   && {rg_req_tag, rg_req_root, rg_req_lcode}
                   == {cr_req_tag, cr_req_root, cr_req_lcode});

  a_cx_take :
  assert property (cx_req_valid && cx_req_ready |-> rg_req_valid && rg_req_ready
                   && {rg_req_tag, rg_req_root, rg_req_lcode}
                   == {cx_req_tag, cx_req_root, cx_req_lcode});

  a_one_take :
  assert property (!(cr_req_ready && cx_req_ready));

  a_take_has_owner :
  assert property (rg_req_valid && rg_req_ready |-> (cr_req_valid && cr_req_ready)
                   || (cx_req_valid && cx_req_ready));

  // every beat goes to the requester of the oldest open sequence
  bit owners[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      owners.delete();
    end else begin
      if (rg_valid && rg_ready) begin
        a_beat_owned : assert (owners.size() != 0);
        if (owners.size() != 0) begin
          a_beat_route :
          assert (owners[0] ? (cx_valid && cx_ready && !cr_valid)
                            : (cr_valid && cr_ready && !cx_valid))
          else $error("root beat routed away from its requester");
          if (rg_last) void'(owners.pop_front());
        end
      end else begin
        a_no_beat : assert (!(cr_valid && cr_ready) && !(cx_valid && cx_ready));
      end
      if (cr_req_valid && cr_req_ready) owners.push_back(1'b0);
      if (cx_req_valid && cx_req_ready) owners.push_back(1'b1);
    end
  end

endmodule

bind ipr_rg_share ipr_corr_rg_share_chk #(.TW(TW)) u_corr_rg_share_chk (.*);
