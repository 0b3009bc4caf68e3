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
    input logic [ 15:0] st_ctx_done,
    input logic         rel_valid,
    input logic [  3:0] rel_tag,
    input logic [ 15:0] st_prod
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int NC = 16;
  localparam int QD = 32;
  localparam int MD = 64;
  localparam int RB = 34;
  localparam logic [1:0] H_IDLE = 2'd0;
  localparam logic [1:0] H_RUN = 2'd2;

  typedef struct packed {
    logic [15:0] dindex;
    logic [1:0]  fdm;
  } token_t;

  wire tok_push = tok_valid && tok_ready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  // tokens in order as a ring, contexts held by accepted tokens
  token_t tokens[MD];
  int unsigned first;
  int unsigned last;
  logic [15:0] owned_reg;
  logic [15:0] done_prev_reg;
  logic [5:0] beat_reg;
  logic [2:0] fo_reg;
  logic [15:0] acked_reg;
  int aw_open;
  int w_open;
  int unsigned records = 0;

  wire header = w_take && (beat_reg == 6'd0);
  wire token_t head = tokens[first%MD];
  wire held = (last != first);

  function automatic logic [2:0] last_fo(input logic [1:0] fdm);
    last_fo = (3'd1 << fdm) - 3'd1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      first <= 0;
      last <= 0;
      owned_reg <= '0;
      done_prev_reg <= '0;
      beat_reg <= '0;
      fo_reg <= '0;
      acked_reg <= '0;
      aw_open <= 0;
      w_open <= 0;
    end else begin
      done_prev_reg <= st_ctx_done;
      if (w_take) beat_reg <= m_axi_wlast ? 6'd0 : beat_reg + 6'd1;
      if (header && held) begin
        records++;
        if (fo_reg == last_fo(head.fdm)) begin
          fo_reg <= 3'd0;
          first  <= first + 1;
        end else begin
          fo_reg <= fo_reg + 3'd1;
        end
      end
      if (tok_push) begin
        tokens[last%MD] <= '{tok_data[65:50], tok_data[10:9]};
        last <= last + 1;
      end
      if (rel_valid) owned_reg[rel_tag] <= 1'b0;
      if (tok_push && tok_data[4]) owned_reg[tok_data[3:0]] <= 1'b1;
      if (b_take) acked_reg <= acked_reg + 16'd1;
      aw_open <= aw_open + aw_take - b_take;
      w_open  <= w_open + (w_take && m_axi_wlast) - b_take;
    end
  end

  f_rw_record_order :
  assert property (header |-> held && m_axi_wdata[63:48] == head.dindex &&
                   m_axi_wdata[10:8] == fo_reg && m_axi_wdata[13:12] == head.fdm);
  f_rw_beats :
  assert property (w_take |-> m_axi_wlast == (beat_reg == 6'd33));
  f_rw_prod :
  assert property (st_prod == acked_reg);
  f_rw_release_owned :
  assert property (rel_valid |-> owned_reg[rel_tag]);
  f_rw_two_open :
  assert property (aw_open <= 2);

  // supporting invariants of the proofs
  wire [5:0] q_wr = ipr_report_writer.u_queue.tok_wr_reg;
  wire [5:0] q_rd = ipr_report_writer.u_queue.tok_rd_reg;
  wire [5:0] q_len = q_wr - q_rd;
  wire [1:0] h_state = ipr_report_writer.u_queue.head_state_reg;
  wire [73:0] h_tok = ipr_report_writer.u_queue.head_tok_reg;
  wire [2:0] h_fo = ipr_report_writer.u_queue.head_fo_reg;
  wire h_owned = ipr_report_writer.u_queue.head_owned_reg;
  wire prep_valid = ipr_report_writer.u_queue.prep_valid_reg;
  wire prep_release = ipr_report_writer.u_queue.prep_release_reg;
  wire [3:0] prep_tag = ipr_report_writer.u_queue.prep_tag_reg;
  wire [2:0] w_count = ipr_report_writer.u_issue.u_wfifo.count_reg;
  wire [1:0] w_rd = ipr_report_writer.u_issue.u_wfifo.rd_ptr_reg;
  wire [1:0] w_wr = ipr_report_writer.u_issue.u_wfifo.wr_ptr_reg;
  wire w_stage = ipr_report_writer.u_issue.beat_valid_reg;
  wire [2:0] w_len = w_count + 3'(w_stage);
  wire gen_active = ipr_report_writer.u_issue.gen_active_reg;
  wire [5:0] gen_beat = ipr_report_writer.u_issue.gen_beat_reg;
  wire [1:0] out_count = ipr_report_writer.u_issue.out_count_reg;
  wire burst_head = ipr_report_writer.u_issue.burst_head_reg;
  wire [1:0] burst_release = ipr_report_writer.u_issue.burst_release_reg;
  wire [15:0] dropped = ipr_report_writer.u_store.tag_dropped_reg;
  wire r_valid = ipr_report_writer.u_store.r_valid_reg;
  wire [3:0] r_tag = ipr_report_writer.u_store.r_tag_reg;

  function automatic int place(input int j);
    place = (int'(beat_reg) + j) % RB;
  endfunction

  // the j-th beat from the bus: w fifo entries, then the beat stage
  function automatic logic [128:0] chain_beat(input int j);
    if (3'(j) < w_count) begin
      chain_beat = ipr_report_writer.u_issue.u_wfifo.mem[2'(w_rd+2'(j))];
    end else begin
      chain_beat = {ipr_report_writer.u_issue.beat_last_reg, ipr_report_writer.u_issue.beat_hdr_reg};
    end
  endfunction

  // every header still to reach the bus, from the write fifo back to the
  // token queue, follows the token order from the next expected record
  logic chain_ok;
  logic places_ok;
  logic [3:0] hold_count[NC];
  logic hold_ok;
  logic seq_ok;
  logic done_ok;

  always @(*) begin
    logic [127:0] data;
    logic last_flag;
    int unsigned index;
    logic [2:0] fo;
    logic [73:0] token;
    logic [4:0] pos;
    logic [3:0] tag;
    logic releasing;
    int lasts;
    chain_ok = 1'b1;
    places_ok = 1'b1;
    lasts = 0;
    index = first;
    fo = fo_reg;
    for (int j = 0; j < 4; j++) begin
      {last_flag, data} = chain_beat(j);
      if (3'(j) < w_len) begin
        if (last_flag != (place(j) == RB - 1)) places_ok = 1'b0;
        if (last_flag) lasts++;
        if (place(j) == 0) begin
          if (index == last || data[63:48] != tokens[index%MD].dindex || data[10:8] != fo ||
              data[13:12] != tokens[index%MD].fdm) begin
            chain_ok = 1'b0;
          end
          if (fo == last_fo(tokens[index%MD].fdm)) begin
            index++;
            fo = 3'd0;
          end else begin
            fo++;
          end
        end
      end
    end
    if (w_stage && ipr_report_writer.u_issue.beat_header_reg != (place(int'(w_count)) < 2)) places_ok = 1'b0;
    if ((int'(gen_active ? gen_beat : 6'd0) - place(int'(w_len))) % RB != 0) places_ok = 1'b0;
    if (out_count - w_open != int'(gen_active) + lasts) places_ok = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (s == 0 ? (gen_active && gen_beat == 6'd0) : prep_valid) begin
        data = (s == 0) ? ipr_report_writer.u_issue.gen_hdr0_reg : ipr_report_writer.u_queue.prep_hdr0_reg;
        if (index == last || data[63:48] != tokens[index%MD].dindex || data[10:8] != fo ||
            data[13:12] != tokens[index%MD].fdm) begin
          chain_ok = 1'b0;
        end
        if (fo == last_fo(tokens[index%MD].fdm)) begin
          index++;
          fo = 3'd0;
        end else begin
          fo++;
        end
      end
    end
    if (fo != ((h_state == H_RUN) ? h_fo : 3'd0) || int'(q_len) != int'(last - index)) chain_ok = 1'b0;
    for (int k = 0; k < QD; k++) begin
      token = ipr_report_writer.u_queue.tok_mem_reg[5'(q_rd + 6'(k))];
      if (6'(k) < q_len && (token[65:50] != tokens[(index+k)%MD].dindex || token[10:9] != tokens[(index+k)%MD].fdm)) begin
        chain_ok = 1'b0;
      end
    end

    // one holder of every owned context
    seq_ok = 1'b1;
    for (int t = 0; t < NC; t++) hold_count[t] = 4'd0;
    for (int k = 0; k < QD; k++) begin
      pos = 5'(q_rd + 6'(k));
      token = ipr_report_writer.u_queue.tok_mem_reg[pos];
      tag = token[3:0];
      if (6'(k) < q_len && !(k == 0 && h_state == H_RUN) && token[4] && !ipr_report_writer.u_queue.drop_mark_reg[pos]) begin
        hold_count[tag]++;
        if (ipr_report_writer.u_store.tag_seq_reg[tag] != pos) seq_ok = 1'b0;
      end
    end
    if (h_state == H_RUN && h_owned) hold_count[h_tok[3:0]]++;
    if (prep_valid && prep_release) hold_count[prep_tag]++;
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < out_count && burst_release[1'(burst_head+1'(i))]) begin
        hold_count[ipr_report_writer.u_issue.burst_tag_reg[1'(burst_head+1'(i))]]++;
      end
    end
    if (rel_valid) hold_count[rel_tag]++;
    hold_ok = 1'b1;
    done_ok = 1'b1;
    for (int t = 0; t < NC; t++) begin
      if (owned_reg[t] ? (dropped[t] ? hold_count[t] != 0 : hold_count[t] != 1) : (hold_count[t] != 0 || dropped[t])) begin
        hold_ok = 1'b0;
      end
      releasing = (h_state == H_RUN && h_owned && h_tok[3:0] == 4'(t)) ||
          (prep_valid && prep_release && prep_tag == 4'(t)) || (rel_valid && rel_tag == 4'(t));
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < out_count && burst_release[1'(burst_head+1'(i))] &&
            ipr_report_writer.u_issue.burst_tag_reg[1'(burst_head+1'(i))] == 4'(t)) begin
          releasing = 1'b1;
        end
      end
      if (releasing && !(st_ctx_done[t] && done_prev_reg[t])) done_ok = 1'b0;
    end
  end

  f_hw_out_count :
  assert property (int'(out_count) == aw_open + int'(m_axi_awvalid) && out_count <= 2);
  f_hw_w_fifo :
  assert property (w_count <= 3'd4 && w_len <= 3'd4 && 2'(w_wr - w_rd) == w_count[1:0]);
  f_hw_w_places :
  assert property (beat_reg < 6'(RB) && (!gen_active || gen_beat < 6'(RB)) && places_ok && w_open <= out_count);
  f_ho_head :
  assert property (h_state <= H_RUN && (h_state == H_IDLE ||
                                        (q_len != 6'd0 && ipr_report_writer.u_queue.head_pos_reg == q_rd[4:0] &&
                                         h_tok == ipr_report_writer.u_queue.tok_mem_reg[q_rd[4:0]])));
  f_ho_head_fo :
  assert property (h_state != H_RUN || h_fo <= last_fo(h_tok[10:9]));
  f_ho_queue :
  assert property (q_len <= 6'(QD));
  f_ho_chain :
  assert property (chain_ok);
  f_hr_done_view :
  assert property (ipr_report_writer.u_store.done_reg == done_prev_reg);
  f_hr_done_owned :
  assert property ((st_ctx_done & ~owned_reg) == '0);
  f_hr_done_fall :
  assert property ((done_prev_reg & ~st_ctx_done & owned_reg) == '0);
  f_hr_result :
  assert property (r_valid |-> owned_reg[r_tag] && !done_prev_reg[r_tag]);
  f_hr_hold :
  assert property (hold_ok);
  f_hr_release_done :
  assert property (done_ok);
  f_hr_seq :
  assert property (seq_ok);

endmodule

bind ipr_report_writer ipr_formal_writer_chk u_formal_writer_chk (.*);
