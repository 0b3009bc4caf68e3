module ipr_formal_ctx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        free_valid,
    input logic [ 3:0] free_tag,
    input logic        all_free,
    input logic        wr,
    input logic [ 3:0] wr_tag,
    input logic        rel_valid,
    input logic [ 3:0] rel_tag,
    input logic        arm_fire,
    input logic [ 3:0] arm_tag,
    input logic        bad_set,
    input logic [ 3:0] bad_tag,
    input logic        cancel_valid,
    input logic [ 3:0] cancel_tag,
    input logic [ 3:0] cancel_reason,
    input logic        done_set,
    input logic [ 3:0] done_tag,
    input logic [15:0] busy_reg,
    input logic [15:0] st_done,
    input logic [15:0] st_bad,
    input logic [63:0] st_reason
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // owners and marks as the requests describe them
  logic [15:0] owned_reg;
  logic [15:0] done_reg;
  logic [15:0] bad_reg;
  logic [15:0] armed_reg;
  logic [63:0] reason_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg  <= '0;
      done_reg   <= '0;
      bad_reg    <= '0;
      armed_reg  <= '0;
      reason_reg <= '0;
    end else begin
      if (done_set) done_reg[done_tag] <= 1'b1;
      // a stream mark counts only on an armed context
      if (arm_fire) armed_reg[arm_tag] <= 1'b1;
      if (bad_set && !bad_reg[bad_tag] && (armed_reg[bad_tag] || (arm_fire && arm_tag == bad_tag))) begin
        bad_reg[bad_tag] <= 1'b1;
        reason_reg[4*bad_tag+:4] <= 4'd7;
      end
      if (cancel_valid) begin
        done_reg[cancel_tag] <= 1'b1;
        if (!bad_reg[cancel_tag]) begin
          bad_reg[cancel_tag] <= 1'b1;
          reason_reg[4*cancel_tag+:4] <= cancel_reason;
        end
      end
      if (rel_valid) begin
        armed_reg[rel_tag] <= 1'b0;
        owned_reg[rel_tag] <= 1'b0;
        done_reg[rel_tag] <= 1'b0;
        bad_reg[rel_tag] <= 1'b0;
        reason_reg[4*rel_tag+:4] <= 4'd0;
      end
      if (wr) begin
        armed_reg[wr_tag] <= 1'b0;
        owned_reg[wr_tag] <= 1'b1;
        done_reg[wr_tag] <= 1'b0;
        bad_reg[wr_tag] <= 1'b0;
        reason_reg[4*wr_tag+:4] <= 4'd0;
      end
    end
  end

  wire [15:0] below_offer = (16'd1 << free_tag) - 16'd1;

  f_ctx_offer_free :
  assert property (!free_valid || !owned_reg[free_tag]);
  f_ctx_offer_lowest :
  assert property (free_valid == !(&owned_reg) && (~owned_reg & below_offer) == '0);
  f_ctx_busy_exact :
  assert property (busy_reg == owned_reg);
  f_ctx_all_free :
  assert property (all_free == (owned_reg == '0));
  f_ctx_marks_owned :
  assert property (((st_done | st_bad) & ~owned_reg) == '0);
  f_ctx_done_exact :
  assert property (st_done == done_reg);
  f_ctx_bad_exact :
  assert property (st_bad == bad_reg);
  f_ctx_reason_exact :
  assert property (st_reason == reason_reg);

endmodule

bind ipr_ctx_table ipr_formal_ctx_chk u_formal_ctx_chk (.*);
