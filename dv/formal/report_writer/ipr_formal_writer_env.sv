`include "ipr_defs.vh"

module ipr_formal_writer_env #(
    parameter bit PROGRESS = 1'b0,
    parameter bit CONTROL  = 1'b0,
    parameter bit ORDER    = 1'b0,
    parameter bit RELEASE  = 1'b0,
    parameter int BOUND    = 12,
    parameter int TOK_LOG2 = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_axi_awready,
    input logic                   m_axi_wready,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,
    input logic [`IPR_AXI_AW-1:0] cfg_base,
    input logic [            3:0] cfg_size_log2,
    input logic [           15:0] cfg_cons_free,
    input logic                   soft_stop,
    input logic                   tok_valid,
    input logic [  `IPR_TK_W-1:0] tok_data,
    input logic                   dr_valid,
    input logic [ `IPR_TAG_W-1:0] dr_tag,
    input logic [            2:0] dr_fo,
    input logic [            5:0] dr_pre,
    input logic                   dr_detect,
    input logic                   dr_fo_valid,
    input logic [ `IPR_TAG_W-1:0] dr_fo_tag,
    input logic [            2:0] dr_fo_index,
    input logic [  `IPR_NCTX-1:0] done_pulse,
    input logic [  `IPR_NCTX-1:0] st_ctx_bad,
    input logic [`IPR_NCTX*4-1:0] st_ctx_reason,
    input logic [            7:0] pick_seed,
    input logic [            7:0] fdm_seed
);

  localparam int NC = `IPR_NCTX;
  localparam int TW = `IPR_TAG_W;
  localparam int DW = `IPR_AXI_DW;

  logic [`IPR_AXI_IDW-1:0] m_axi_awid;
  logic [ `IPR_AXI_AW-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_awlock;
  logic [             3:0] m_axi_awcache;
  logic [             2:0] m_axi_awprot;
  logic [             3:0] m_axi_awqos;
  logic                    m_axi_awvalid;
  logic [          DW-1:0] m_axi_wdata;
  logic [        DW/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_bready;
  logic                    tok_ready;
  logic                    rel_valid;
  logic [          TW-1:0] rel_tag;
  logic [            15:0] st_prod;
  logic                    st_wait;
  logic                    ev_record;
  logic                    ev_write_err;
  logic                    ev_drop;
  logic                    axi_idle;
  logic [          NC-1:0] ctx_done_reg;
  logic [            15:0] cfg_cons;

  assign cfg_cons = PROGRESS ? st_prod : cfg_cons_free;

  ipr_report_writer #(
      .TOK_LOG2(TOK_LOG2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    ({`IPR_AXI_IDW{1'b0}}),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .cfg_base     (cfg_base),
      .cfg_size_log2(cfg_size_log2),
      .cfg_cons     (cfg_cons),
      .soft_stop    (soft_stop),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_ready),
      .tok_data     (tok_data),
      .dr_valid     (dr_valid),
      .dr_tag       (dr_tag),
      .dr_fo        (dr_fo),
      .dr_pre       (dr_pre),
      .dr_detect    (dr_detect),
      .dr_delay     ({`IPR_DELAY_W{1'b0}}),
      .dr_power     ({`IPR_POWER_W{1'b0}}),
      .dr_cancel    (1'b0),
      .dr_fo_valid  (dr_fo_valid),
      .dr_fo_tag    (dr_fo_tag),
      .dr_fo_index  (dr_fo_index),
      .dr_noise     ({`IPR_POWER_W{1'b0}}),
      .dr_exp       ({`IPR_EXP_W{1'b0}}),
      .dr_noise1    ({`IPR_POWER_W{1'b0}}),
      .dr_exp1      ({`IPR_EXP_W{1'b0}}),
      .st_ctx_done  (ctx_done_reg),
      .st_ctx_bad   (st_ctx_bad),
      .st_ctx_reason(st_ctx_reason),
      .rel_valid    (rel_valid),
      .rel_tag      (rel_tag),
      .st_prod      (st_prod),
      .st_wait      (st_wait),
      .ev_record    (ev_record),
      .ev_write_err (ev_write_err),
      .ev_drop      (ev_drop),
      .axi_idle     (axi_idle)
  );

  // reset once at the start
  logic started = 1'b0;
  logic live_reg = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    live_reg <= started;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // free values taken in the first cycle and held
  logic [7:0] pick;
  logic [7:0] fdm_table;

  always @(posedge clk) begin
    if (!started) begin
      pick <= pick_seed;
      fdm_table <= fdm_seed;
    end
  end

  // tokens carry their number as the descriptor index, and the number of
  // frequency occasions follows from the index through a free table
  logic [15:0] tok_count_reg;
  wire tok_push = tok_valid && tok_ready;
  wire [TW-1:0] tok_tag = tok_data[`IPR_TK_TAG];
  wire tok_accept = tok_data[`IPR_TK_ACCEPT];

  function automatic [1:0] fdm_of(input [15:0] index);
    fdm_of = fdm_table[2*index[1:0]+:2];
  endfunction

  // contexts: owned from an accepted token until released, done at most once
  logic [NC-1:0] owned_reg;
  logic [NC-1:0] done_prev_reg;
  logic [1:0] tag_fdm_reg[NC];

  always @(*) begin
    if (started) begin
      assume (!tok_valid || tok_ready);
      assume (!tok_valid || tok_data[`IPR_TK_DINDEX] == tok_count_reg);
      assume (!tok_valid || tok_data[`IPR_TK_FDM_LOG2] == fdm_of(tok_count_reg));
      assume (!(tok_valid && tok_accept) || !owned_reg[tok_tag]);
      assume ((done_pulse & ~owned_reg) == '0);
      assume (!dr_valid || (owned_reg[dr_tag] && !ctx_done_reg[dr_tag] &&
                            dr_fo <= (3'd1 << tag_fdm_reg[dr_tag]) - 3'd1));
      assume (!dr_fo_valid || (owned_reg[dr_fo_tag] && !ctx_done_reg[dr_fo_tag] &&
                               dr_fo_index <= (3'd1 << tag_fdm_reg[dr_fo_tag]) - 3'd1));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_count_reg <= 16'd0;
      owned_reg <= '0;
      ctx_done_reg <= '0;
      done_prev_reg <= '0;
    end else begin
      done_prev_reg <= ctx_done_reg;
      if (tok_push) tok_count_reg <= tok_count_reg + 16'd1;
      ctx_done_reg <= ctx_done_reg | done_pulse;
      if (rel_valid) begin
        owned_reg[rel_tag] <= 1'b0;
        ctx_done_reg[rel_tag] <= 1'b0;
      end
      if (tok_push && tok_accept) begin
        owned_reg[tok_tag]   <= 1'b1;
        tag_fdm_reg[tok_tag] <= tok_data[`IPR_TK_FDM_LOG2];
      end
    end
  end

  // write slave: a response only for a burst whose address and last beat
  // were both taken, held until taken
  logic [7:0] aw_count_reg;
  logic [7:0] wlast_count_reg;
  logic [7:0] b_count_reg;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire [7:0] aw_open = aw_count_reg - b_count_reg;
  wire [7:0] w_open = wlast_count_reg - b_count_reg;
  logic b_hold_reg;

  always @(*) begin
    if (started) begin
      assume (!m_axi_bvalid || (aw_open != 8'd0 && w_open != 8'd0));
      if (b_hold_reg) assume (m_axi_bvalid);
      if (PROGRESS) begin
        assume (m_axi_awready && m_axi_wready && !soft_stop);
        assume (cfg_size_log2 >= 4'd2 && cfg_size_log2 <= 4'd12);
        assume (m_axi_bvalid == (aw_open != 8'd0 && w_open != 8'd0));
        assume (fdm_table == 8'd0);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count_reg <= 8'd0;
      wlast_count_reg <= 8'd0;
      b_count_reg <= 8'd0;
      b_hold_reg <= 1'b0;
    end else begin
      if (aw_take) aw_count_reg <= aw_count_reg + 8'd1;
      if (w_take && m_axi_wlast) wlast_count_reg <= wlast_count_reg + 8'd1;
      if (b_take) b_count_reg <= b_count_reg + 8'd1;
      b_hold_reg <= m_axi_bvalid && !m_axi_bready;
    end
  end

  // records as seen on the write data channel
  logic [5:0] beat_reg;
  logic [15:0] exp_index_reg;
  logic [2:0] exp_fo_reg;
  logic [15:0] acked_reg;
  wire header = w_take && (beat_reg == 6'd0);
  wire [15:0] rec_index = m_axi_wdata[63:48];
  wire [2:0] rec_fo = m_axi_wdata[10:8];
  wire [1:0] rec_fdm = m_axi_wdata[13:12];
  wire [1:0] exp_fdm = fdm_of(exp_index_reg);
  wire exp_last = (exp_fo_reg == (3'd1 << exp_fdm) - 3'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 6'd0;
      exp_index_reg <= 16'd0;
      exp_fo_reg <= 3'd0;
      acked_reg <= 16'd0;
    end else begin
      if (w_take) beat_reg <= m_axi_wlast ? 6'd0 : beat_reg + 6'd1;
      if (header) begin
        exp_fo_reg <= exp_last ? 3'd0 : exp_fo_reg + 3'd1;
        if (exp_last) exp_index_reg <= exp_index_reg + 16'd1;
      end
      if (b_take) acked_reg <= acked_reg + 16'd1;
    end
  end

  // safety properties
  always @(posedge clk) begin
    if (started) begin
      if (!CONTROL && !RELEASE) begin
        rw_record_order :
        assert (!header || (rec_index == exp_index_reg && rec_fo == exp_fo_reg && rec_fdm == exp_fdm));
        rw_record_known : assert (!header || exp_index_reg != tok_count_reg);
      end
      if (!CONTROL && !ORDER) begin
        rw_release_owned : assert (!rel_valid || owned_reg[rel_tag]);
      end
      rw_beats : assert (!w_take || (m_axi_wlast == (beat_reg == 6'(`IPR_REC_BEATS - 1))));
      rw_prod : assert (st_prod == acked_reg);
      rw_two_open : assert (aw_open <= 8'd2);
    end
  end

  // bounded progress: once every record ahead of the picked token is
  // acknowledged and the token no longer waits for its context, its records
  // are acknowledged within BOUND cycles
  logic [15:0] rec_total_reg;
  logic [15:0] pick_first_reg;
  logic [15:0] pick_end_reg;
  logic pick_pushed_reg;
  logic pick_ready_reg;
  logic [TW-1:0] pick_tag_reg;
  logic pick_accept_reg;
  logic [8:0] wait_reg;

  wire pick_push = tok_push && (tok_count_reg[7:0] == pick) && (tok_count_reg[15:8] == 8'd0);
  wire pick_due = pick_pushed_reg && (!pick_accept_reg || ctx_done_reg[pick_tag_reg]) &&
      (acked_reg >= pick_first_reg) && (acked_reg < pick_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_total_reg <= 16'd0;
      pick_pushed_reg <= 1'b0;
      wait_reg <= 9'd0;
    end else begin
      if (tok_push) rec_total_reg <= rec_total_reg + (16'd1 << tok_data[`IPR_TK_FDM_LOG2]);
      if (pick_push) begin
        pick_pushed_reg <= 1'b1;
        pick_first_reg <= rec_total_reg;
        pick_end_reg <= rec_total_reg + (16'd1 << tok_data[`IPR_TK_FDM_LOG2]);
        pick_tag_reg <= tok_tag;
        pick_accept_reg <= tok_accept;
      end
      if (pick_due && wait_reg != 9'h1FF) wait_reg <= wait_reg + 9'd1;
    end
  end

  always @(posedge clk) begin
    if (live_reg && PROGRESS) begin
      rw_progress : assert (wait_reg <= 9'(BOUND));
    end
  end

  // induction helpers for the bursts and beats, used by the control task:
  // the beats between the generator and the bus are followed by their place
  // in the record
  localparam logic [5:0] LAST_BEAT = 6'(`IPR_REC_BEATS - 1);
  localparam int WCHAIN = 4;

  wire [2:0] w_count = dut.u_issue.u_wfifo.count_reg;
  wire w_stage = dut.u_issue.beat_valid_reg;
  wire [2:0] w_len = w_count + 3'(w_stage);
  wire [7:0] w_fill = 8'(dut.u_issue.u_wfifo.wr_ptr_reg - dut.u_issue.u_wfifo.rd_ptr_reg);
  wire [6:0] w_end = 7'(beat_reg) + 7'(w_len);
  wire [6:0] gen_place = dut.u_issue.gen_active_reg ? 7'(dut.u_issue.gen_beat_reg) : 7'd0;

  // the j-th beat from the bus: w fifo entries, then the beat stage
  function automatic [DW:0] chain_beat(input int j);
    if (3'(j) < w_count) begin
      chain_beat = dut.u_issue.u_wfifo.mem[2'(dut.u_issue.u_wfifo.rd_ptr_reg + j)];
    end else begin
      chain_beat = {dut.u_issue.beat_last_reg, dut.u_issue.beat_hdr_reg};
    end
  endfunction

  function automatic logic [5:0] place_of(input int j);
    logic [6:0] sum;
    sum = 7'(beat_reg) + 7'(j);
    place_of = 6'(sum % 7'(`IPR_REC_BEATS));
  endfunction

  logic w_last_bad;
  logic [2:0] w_lasts;

  always @(*) begin
    logic [DW:0] beat;
    w_last_bad = 1'b0;
    w_lasts = 3'd0;
    for (int j = 0; j < WCHAIN; j++) begin
      beat = chain_beat(j);
      if (3'(j) < w_len) begin
        if (beat[DW] != (place_of(j) == LAST_BEAT)) w_last_bad = 1'b1;
        if (beat[DW]) w_lasts = w_lasts + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (started && (CONTROL || ORDER || RELEASE)) begin
      hw_out_count : assert (8'(dut.u_issue.out_count_reg) == aw_open + 8'(m_axi_awvalid));
      hw_out_limit : assert (dut.u_issue.out_count_reg <= 2'd2);
      hw_w_open :
      assert (8'(dut.u_issue.out_count_reg) - w_open == 8'(dut.u_issue.gen_active_reg) + 8'(w_lasts) &&
              w_open <= 8'(dut.u_issue.out_count_reg));
      hw_w_fifo : assert (w_count <= 3'd4 && 2'(w_fill) == w_count[1:0] && w_len <= 3'd4);
      hw_w_places :
      assert (beat_reg <= LAST_BEAT && (!dut.u_issue.gen_active_reg || dut.u_issue.gen_beat_reg <= LAST_BEAT) && !w_last_bad &&
              (w_end % 7'(`IPR_REC_BEATS)) == (gen_place % 7'(`IPR_REC_BEATS)));
      hw_b_hold : assert (!b_hold_reg || (aw_open != 8'd0 && w_open != 8'd0));
    end
  end


  // induction helpers for record order: every header still to reach the bus
  // is followed from the write fifo back to the token queue, and the headers
  // must form the sequence of records that starts at the next expected one
  localparam int QD = 1 << TOK_LOG2;
  localparam int QW = TOK_LOG2;
  localparam logic [1:0] H_IDLE = 2'd0;
  localparam logic [1:0] H_RUN = 2'd2;

  wire [QW:0] q_wr = dut.u_queue.tok_wr_reg;
  wire [QW:0] q_rd = dut.u_queue.tok_rd_reg;
  wire [QW:0] q_len = q_wr - q_rd;
  wire [15:0] q_base = tok_count_reg - 16'(q_len);
  wire [1:0] h_state = dut.u_queue.head_state_reg;
  wire [`IPR_TK_W-1:0] h_tok = dut.u_queue.head_tok_reg;
  wire [2:0] h_fo = dut.u_queue.head_fo_reg;

  function automatic [2:0] last_fo(input [15:0] index);
    last_fo = (3'd1 << fdm_of(index)) - 3'd1;
  endfunction

  function automatic [18:0] next_record(input [18:0] record);
    next_record = (record[2:0] == last_fo(record[18:3])) ? {record[18:3] + 16'd1, 3'd0} :
        {record[18:3], record[2:0] + 3'd1};
  endfunction

  function automatic logic header_is(input [DW-1:0] data, input [18:0] record);
    header_is = data[63:48] == record[18:3] && data[10:8] == record[2:0] && data[13:12] == fdm_of(record[18:3]);
  endfunction

  logic [18:0] chain_end;
  logic chain_bad;
  logic queue_bad;

  always @(*) begin
    logic [DW-1:0] data;
    logic [6:0] sum;
    logic [18:0] cur;
    logic [5:0] pos;
    logic [15:0] index;
    logic [`IPR_TK_W-1:0] token;
    cur = {exp_index_reg, exp_fo_reg};
    chain_bad = 1'b0;
    for (int j = 0; j < WCHAIN; j++) begin
      data = DW'(chain_beat(j));
      if (3'(j) < w_len && place_of(j) == 6'd0) begin
        if (!header_is(data, cur)) chain_bad = 1'b1;
        cur = next_record(cur);
      end
    end
    if (dut.u_issue.gen_active_reg && dut.u_issue.gen_beat_reg == 6'd0) begin
      if (!header_is(dut.u_issue.gen_hdr0_reg, cur)) chain_bad = 1'b1;
      cur = next_record(cur);
    end
    if (dut.u_queue.prep_valid_reg) begin
      if (!header_is(dut.u_queue.prep_hdr0_reg, cur)) chain_bad = 1'b1;
      cur = next_record(cur);
    end
    chain_end = cur;

    queue_bad = 1'b0;
    for (int k = 0; k < QD; k++) begin
      index = q_base + 16'(k);
      token = dut.u_queue.tok_mem_reg[QW'(q_rd + (QW+1)'(k))];
      if ((QW+1)'(k) < q_len && (token[`IPR_TK_DINDEX] != index || token[`IPR_TK_FDM_LOG2] != fdm_of(index))) begin
        queue_bad = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (started && (ORDER || RELEASE)) begin
      ho_head :
      assert (h_state <= H_RUN && (h_state == H_IDLE ||
                                   (q_len != '0 && dut.u_queue.head_pos_reg == q_rd[QW-1:0] &&
                                    h_tok == dut.u_queue.tok_mem_reg[q_rd[QW-1:0]])));
    end
    if (started && ORDER) begin
      ho_expected : assert (exp_fo_reg <= last_fo(exp_index_reg));
      ho_queue : assert (q_len <= (QW+1)'(QD) && !queue_bad);
      ho_head_fo : assert (h_state != H_RUN || h_fo <= last_fo(q_base));
      ho_beat_header : assert (!w_stage || dut.u_issue.beat_header_reg == (place_of(int'(w_count)) < 6'd2));
      ho_chain : assert (!chain_bad);
      ho_chain_end : assert (chain_end == {q_base, (h_state == H_RUN) ? h_fo : 3'd0});
    end
  end


  // induction helpers for releases: a context is owned exactly while one of
  // the following holds a release for it, and a drop mark excludes the rest
  //   an accepted token in the queue that is not marked dropped
  //   the head after it found the context done
  //   the prepared last record of the token
  //   an open burst of that record
  //   the release register
  //   the dropped flag of the tag
  logic [5:0] hold_count[NC];
  logic seq_bad;

  always @(*) begin
    logic [`IPR_TK_W-1:0] token;
    logic [QD-1:0] live;
    logic [TW-1:0] tags[QD];
    logic [QW-1:0] places[QD];
    logic [TW-1:0] burst_tag;
    seq_bad = 1'b0;
    for (int k = 0; k < QD; k++) begin
      places[k] = QW'(q_rd + (QW+1)'(k));
      token = dut.u_queue.tok_mem_reg[places[k]];
      tags[k] = token[`IPR_TK_TAG];
      live[k] = (QW+1)'(k) < q_len && !(k == 0 && h_state == H_RUN) && token[`IPR_TK_ACCEPT] &&
          !dut.u_queue.drop_mark_reg[places[k]];
      if (live[k] && dut.u_store.tag_seq_reg[tags[k]] != places[k]) seq_bad = 1'b1;
    end
    for (int t = 0; t < NC; t++) begin
      hold_count[t] = 6'd0;
      for (int k = 0; k < QD; k++) begin
        if (live[k] && tags[k] == TW'(t)) hold_count[t] = hold_count[t] + 6'd1;
      end
      if (h_state == H_RUN && dut.u_queue.head_owned_reg && h_tok[`IPR_TK_TAG] == TW'(t)) begin
        hold_count[t] = hold_count[t] + 6'd1;
      end
      if (dut.u_queue.prep_valid_reg && dut.u_queue.prep_release_reg && dut.u_queue.prep_tag_reg == TW'(t)) begin
        hold_count[t] = hold_count[t] + 6'd1;
      end
      for (int i = 0; i < 2; i++) begin
        burst_tag = dut.u_issue.burst_tag_reg[1'(dut.u_issue.burst_head_reg + 1'(i))];
        if (2'(i) < dut.u_issue.out_count_reg && dut.u_issue.burst_release_reg[1'(dut.u_issue.burst_head_reg + 1'(i))] &&
            burst_tag == TW'(t)) begin
          hold_count[t] = hold_count[t] + 6'd1;
        end
      end
      if (rel_valid && rel_tag == TW'(t)) hold_count[t] = hold_count[t] + 6'd1;
    end
  end

  logic hold_bad;
  logic done_bad;

  always @(*) begin
    logic releasing;
    hold_bad = 1'b0;
    done_bad = 1'b0;
    for (int t = 0; t < NC; t++) begin
      if (owned_reg[t] ? (dut.u_store.tag_dropped_reg[t] ? hold_count[t] != 6'd0 : hold_count[t] != 6'd1) :
          (hold_count[t] != 6'd0 || dut.u_store.tag_dropped_reg[t])) begin
        hold_bad = 1'b1;
      end
      releasing = (h_state == H_RUN && dut.u_queue.head_owned_reg && h_tok[`IPR_TK_TAG] == TW'(t)) ||
          (dut.u_queue.prep_valid_reg && dut.u_queue.prep_release_reg && dut.u_queue.prep_tag_reg == TW'(t)) ||
          (rel_valid && rel_tag == TW'(t));
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < dut.u_issue.out_count_reg && dut.u_issue.burst_release_reg[1'(dut.u_issue.burst_head_reg + 1'(i))] &&
            dut.u_issue.burst_tag_reg[1'(dut.u_issue.burst_head_reg + 1'(i))] == TW'(t)) begin
          releasing = 1'b1;
        end
      end
      if (releasing && !(ctx_done_reg[t] && done_prev_reg[t])) done_bad = 1'b1;
    end
  end

  wire [TW-1:0] r_tag = dut.u_store.r_tag_reg;

  always @(posedge clk) begin
    if (started && RELEASE) begin
      ho_queue_length : assert (q_len <= (QW+1)'(QD));
      hr_done_view : assert (dut.u_store.done_reg == done_prev_reg);
      hr_done_owned : assert ((ctx_done_reg & ~owned_reg) == '0);
      hr_done_fall : assert ((done_prev_reg & ~ctx_done_reg & owned_reg) == '0);
      hr_result : assert (!dut.u_store.r_valid_reg || (owned_reg[r_tag] && !done_prev_reg[r_tag]));
      hr_hold : assert (!hold_bad);
      hr_release_done : assert (!done_bad);
      hr_seq : assert (!seq_bad);
    end
  end

  // a whole record acknowledged, for the reach task
  always @(posedge clk) begin
    if (live_reg && CONTROL) begin
      cv_record : cover (b_take && acked_reg == 16'd0);
    end
  end

endmodule
