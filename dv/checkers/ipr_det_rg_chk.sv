module ipr_det_rg_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         req_valid,
    input logic         req_ready,
    input logic [1:0]   req_lcode,
    input logic         rt_rd_en,
    input logic         out_valid,
    input logic         out_ready,
    input logic [127:0] out_data,
    input logic         out_last
);

  localparam int BEATS[4] = '{35, 143, 210, 288};
  localparam int MAX_PENDING = 4;

  int beat_count;
  int pending[$];

  // output handshake
  a_out_hold: assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data) && $stable(out_last))
    else $error("output beat changed while stalled");

  a_out_reset: assert property (@(posedge clk) !rst_n |=> !out_valid)
    else $error("output valid right after reset");

  // root read follows every accepted request
  a_rt_read: assert property (@(posedge clk) disable iff (!rst_n)
      rt_rd_en == (req_valid && req_ready))
    else $error("root table read without an accepted request");

  // beats per request
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 0;
      pending.delete();
    end else begin
      if (req_valid && req_ready) pending.push_back(BEATS[req_lcode]);
      if (out_valid && out_ready) begin
        a_no_request: assert (pending.size() > 0)
        else $error("beat without a request");
        if (out_last) begin
          a_beats: assert (pending.size() > 0 && beat_count + 1 == pending[0])
          else $error("stream of %0d beats", beat_count + 1);
          if (pending.size() > 0) void'(pending.pop_front());
          beat_count <= 0;
        end else begin
          beat_count <= beat_count + 1;
        end
      end
      a_pending: assert (pending.size() <= MAX_PENDING)
      else $error("more requests accepted than the generator can hold");
    end
  end

endmodule
