module ipr_formal_writer_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         tok_valid,
    input logic         tok_ready,
    input logic [ 73:0] tok_data,
    input logic         rel_valid,
    input logic [  3:0] rel_tag,
    input logic [ 15:0] st_prod
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef struct packed {
    logic [15:0] dindex;
    logic [1:0]  fdm;
  } token_t;

  wire tok_push = tok_valid && tok_ready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  // tokens in order, contexts held by accepted tokens
  token_t tokens[$];
  logic [15:0] owned_reg;
  logic [5:0] beat_reg;
  logic [2:0] fo_reg;
  logic [15:0] acked_reg;
  int aw_open;
  int unsigned records = 0;

  int held;
  token_t head;
  wire header = w_take && (beat_reg == 6'd0);

  always @(*) begin
    held = tokens.size();
    head = (held != 0) ? tokens[0] : '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tokens.delete();
      owned_reg <= '0;
      beat_reg <= '0;
      fo_reg <= '0;
      acked_reg <= '0;
      aw_open <= 0;
    end else begin
      if (w_take) beat_reg <= m_axi_wlast ? 6'd0 : beat_reg + 6'd1;
      if (header && held != 0) begin
        records++;
        if (fo_reg == (3'd1 << head.fdm) - 3'd1) begin
          fo_reg <= 3'd0;
          void'(tokens.pop_front());
        end else begin
          fo_reg <= fo_reg + 3'd1;
        end
      end
      if (tok_push) tokens.push_back('{tok_data[65:50], tok_data[10:9]});
      if (rel_valid) owned_reg[rel_tag] <= 1'b0;
      if (tok_push && tok_data[4]) owned_reg[tok_data[3:0]] <= 1'b1;
      if (b_take) acked_reg <= acked_reg + 16'd1;
      aw_open <= aw_open + aw_take - b_take;
    end
  end

  f_rw_record_order :
  assert property (header |-> held != 0 && m_axi_wdata[63:48] == head.dindex &&
                   m_axi_wdata[10:8] == fo_reg && m_axi_wdata[13:12] == head.fdm);
  f_rw_beats :
  assert property (w_take |-> m_axi_wlast == (beat_reg == 6'd33));
  f_rw_prod :
  assert property (st_prod == acked_reg);
  f_rw_release_owned :
  assert property (rel_valid |-> owned_reg[rel_tag]);
  f_rw_two_open :
  assert property (aw_open <= 2);

endmodule

bind ipr_report_writer ipr_formal_writer_chk u_formal_writer_chk (.*);
