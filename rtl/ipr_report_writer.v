`include "ipr_defs.vh"

module ipr_report_writer (
    input  wire                     clk,
    input  wire                     rst_n,
    output wire [ `IPR_AXI_IDW-1:0] m_axi_awid,
    output wire [  `IPR_AXI_AW-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [              3:0] m_axi_awqos,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [  `IPR_AXI_DW-1:0] m_axi_wdata,
    output wire [`IPR_AXI_DW/8-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [ `IPR_AXI_IDW-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    input  wire [  `IPR_AXI_AW-1:0] cfg_base,
    input  wire [              3:0] cfg_size_log2,
    input  wire [             15:0] cfg_cons,
    input  wire                     soft_stop,
    input  wire                     tok_valid,
    output wire                     tok_ready,
    input  wire [    `IPR_TK_W-1:0] tok_data,
    input  wire                     dr_valid,
    input  wire [   `IPR_TAG_W-1:0] dr_tag,
    input  wire [              2:0] dr_fo,
    input  wire [              5:0] dr_pre,
    input  wire                     dr_detect,
    input  wire [ `IPR_DELAY_W-1:0] dr_delay,
    input  wire [ `IPR_POWER_W-1:0] dr_power,
    input  wire                     dr_fo_valid,
    input  wire [   `IPR_TAG_W-1:0] dr_fo_tag,
    input  wire [              2:0] dr_fo_index,
    input  wire [ `IPR_POWER_W-1:0] dr_noise,
    input  wire [   `IPR_EXP_W-1:0] dr_exp,
    input  wire [    `IPR_NCTX-1:0] st_ctx_done,
    input  wire [    `IPR_NCTX-1:0] st_ctx_bad,
    input  wire [  `IPR_NCTX*4-1:0] st_ctx_reason,
    output wire                     rel_valid,
    output wire [   `IPR_TAG_W-1:0] rel_tag,
    output wire [             15:0] st_prod,
    output wire                     st_wait,
    output wire                     ev_record,
    output wire                     ev_write_err,
    output wire                     ev_drop,
    output wire                     axi_idle
);

  localparam DW = `IPR_AXI_DW;
  localparam TW = `IPR_TAG_W;
  localparam NC = `IPR_NCTX;
  localparam TKW = `IPR_TK_W;
  localparam NSLOT = 16;
  localparam SW = 4;
  localparam TOK_DEPTH = 32;
  localparam QW = 5;
  localparam [5:0] LAST_BEAT = `IPR_REC_BEATS - 1;
  localparam [7:0] AWLEN = `IPR_REC_BEATS - 1;
  localparam OUT_DEPTH = 4;
  localparam [1:0] RESP_OKAY = 2'b00;

  // head states
  localparam [1:0] H_IDLE = 2'd0;
  localparam [1:0] H_WAIT = 2'd1;
  localparam [1:0] H_RUN = 2'd2;

  integer i;

  // token queue, drop marks kept by queue position
  reg [TKW-1:0] tok_mem_reg[0:TOK_DEPTH-1];
  reg [QW:0] tok_wr_reg;
  reg [QW:0] tok_rd_reg;
  reg [TOK_DEPTH-1:0] drop_mark_reg;

  // occasion state by tag
  reg [1:0] tag_fdm_reg[0:NC-1];
  reg [QW-1:0] tag_seq_reg[0:NC-1];
  reg [NC-1:0] tag_started_reg;
  reg [NC-1:0] tag_dropped_reg;
  reg [7:0] tag_mapped_reg[0:NC-1];
  reg [SW-1:0] slot_map_reg[0:NC*8-1];

  // record slots of the buffer
  reg [6:0] slot_npre_reg[0:NSLOT-1];
  reg [6:0] slot_ndet_reg[0:NSLOT-1];
  reg [`IPR_POWER_W-1:0] slot_noise_reg[0:NSLOT-1];
  reg [`IPR_EXP_W-1:0] slot_exp_reg[0:NSLOT-1];
  reg [SW-1:0] free_list_reg[0:NSLOT-1];
  reg [SW-1:0] free_head_reg;
  reg [SW-1:0] free_tail_reg;
  reg [SW:0] credit_reg;

  // registered detector results
  reg r_valid_reg;
  reg [TW-1:0] r_tag_reg;
  reg [2:0] r_fo_reg;
  reg [5:0] r_pre_reg;
  reg r_detect_reg;
  reg [`IPR_DELAY_W-1:0] r_delay_reg;
  reg [`IPR_POWER_W-1:0] r_power_reg;
  reg f_valid_reg;
  reg [TW-1:0] f_tag_reg;
  reg [2:0] f_index_reg;
  reg [`IPR_POWER_W-1:0] f_noise_reg;
  reg [`IPR_EXP_W-1:0] f_exp_reg;
  reg [NC-1:0] done_reg;
  reg ev_drop_reg;

  // token queue
  wire tok_full = (tok_wr_reg[QW] != tok_rd_reg[QW]) && (tok_wr_reg[QW-1:0] == tok_rd_reg[QW-1:0]);
  wire tok_push = tok_valid && !tok_full;
  wire [TW-1:0] push_tag = tok_data[`IPR_TK_TAG];
  wire push_accept = tok_push && tok_data[`IPR_TK_ACCEPT];

  assign tok_ready = !tok_full;

  // first result of an occasion decides between a buffer share and a drop
  wire [TW-1:0] rt = r_tag_reg;
  wire r_first = r_valid_reg && (r_fo_reg == 3'd0) && (r_pre_reg == 6'd0) && !tag_started_reg[rt] &&
      !tag_dropped_reg[rt];
  wire [SW:0] r_need = {{SW{1'b0}}, 1'b1} << tag_fdm_reg[rt];
  wire r_start = r_first && (credit_reg >= r_need);
  wire r_drop = r_first && !r_start;
  wire r_live = r_valid_reg && (tag_started_reg[rt] || r_start);
  wire r_open = r_live && (r_pre_reg == 6'd0);
  wire [6:0] map_index = {rt, r_fo_reg};
  wire r_mapped = tag_mapped_reg[rt][r_fo_reg];
  wire r_write = r_open || (r_live && r_mapped);
  wire [SW-1:0] r_slot = r_open ? free_list_reg[free_head_reg] : slot_map_reg[map_index];
  wire [63:0] r_entry = r_detect_reg ? {r_power_reg, r_delay_reg, 7'd0, 1'b1} : 64'd0;
  wire [8:0] buf_wr_addr = {r_slot, r_pre_reg[5:1]};

  wire f_live = f_valid_reg && tag_started_reg[f_tag_reg] && tag_mapped_reg[f_tag_reg][f_index_reg];
  wire [SW-1:0] f_slot = slot_map_reg[{f_tag_reg, f_index_reg}];

  // slot returns from the generator
  wire gen_end;
  reg gen_free_slot_reg;
  reg gen_credit_reg;
  reg [SW-1:0] gen_slot_reg;
  wire slot_push = gen_end && gen_free_slot_reg;
  wire credit_back = gen_end && gen_credit_reg;

  // token release after the last b response, early release of dropped occasions
  reg rel_valid_reg;
  reg [TW-1:0] rel_tag_reg;
  wire b_fire;
  wire b_release;
  wire [TW-1:0] b_release_tag;
  wire [NC-1:0] early_pend = tag_dropped_reg & done_reg;
  reg early_any;
  reg [TW-1:0] early_tag;

  always @(*) begin
    early_any = 1'b0;
    early_tag = {TW{1'b0}};
    for (i = NC - 1; i >= 0; i = i - 1) begin
      if (early_pend[i]) begin
        early_any = 1'b1;
        early_tag = i[TW-1:0];
      end
    end
  end

  wire early_rel = early_any && !b_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
      done_reg <= {NC{1'b0}};
    end else begin
      r_valid_reg <= dr_valid;
      f_valid_reg <= dr_fo_valid;
      done_reg <= st_ctx_done;
    end
  end

  always @(posedge clk) begin
    r_tag_reg <= dr_tag;
    r_fo_reg <= dr_fo;
    r_pre_reg <= dr_pre;
    r_detect_reg <= dr_detect;
    r_delay_reg <= dr_delay;
    r_power_reg <= dr_power;
    f_tag_reg <= dr_fo_tag;
    f_index_reg <= dr_fo_index;
    f_noise_reg <= dr_noise;
    f_exp_reg <= dr_exp;
  end

  // occasion state
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_started_reg <= {NC{1'b0}};
      tag_dropped_reg <= {NC{1'b0}};
      drop_mark_reg <= {TOK_DEPTH{1'b0}};
      credit_reg <= NSLOT[SW:0];
      free_head_reg <= {SW{1'b0}};
      free_tail_reg <= {SW{1'b0}};
      ev_drop_reg <= 1'b0;
      rel_valid_reg <= 1'b0;
      rel_tag_reg <= {TW{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        tag_mapped_reg[i] <= 8'd0;
        tag_fdm_reg[i] <= 2'd0;
        tag_seq_reg[i] <= {QW{1'b0}};
      end
      for (i = 0; i < NSLOT; i = i + 1) begin
        free_list_reg[i] <= i[SW-1:0];
      end
    end else begin
      ev_drop_reg <= r_drop;

      // a new token takes over the state of its tag
      if (tok_push) begin
        drop_mark_reg[tok_wr_reg[QW-1:0]] <= 1'b0;
      end
      if (push_accept) begin
        tag_fdm_reg[push_tag] <= tok_data[`IPR_TK_FDM_LOG2];
        tag_seq_reg[push_tag] <= tok_wr_reg[QW-1:0];
        tag_started_reg[push_tag] <= 1'b0;
        tag_dropped_reg[push_tag] <= 1'b0;
        tag_mapped_reg[push_tag] <= 8'd0;
      end

      if (r_start) begin
        tag_started_reg[rt] <= 1'b1;
      end
      if (r_drop) begin
        tag_dropped_reg[rt] <= 1'b1;
        drop_mark_reg[tag_seq_reg[rt]] <= 1'b1;
      end
      if (r_open) begin
        tag_mapped_reg[rt][r_fo_reg] <= 1'b1;
        free_head_reg <= free_head_reg + 1'b1;
      end

      // buffer credit and free slots
      credit_reg <= credit_reg - (r_start ? r_need : {(SW + 1) {1'b0}}) + {{SW{1'b0}}, credit_back};
      if (slot_push) begin
        free_list_reg[free_tail_reg] <= gen_slot_reg;
        free_tail_reg <= free_tail_reg + 1'b1;
      end

      // releases
      rel_valid_reg <= b_release || early_rel;
      rel_tag_reg   <= b_release ? b_release_tag : early_tag;
      if (b_release) begin
        tag_started_reg[b_release_tag] <= 1'b0;
        tag_mapped_reg[b_release_tag]  <= 8'd0;
      end
      if (early_rel) begin
        tag_dropped_reg[early_tag] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (r_open) begin
      slot_map_reg[map_index] <= r_slot;
    end
    if (r_write) begin
      if (r_open) begin
        slot_npre_reg[r_slot] <= 7'd1;
        slot_ndet_reg[r_slot] <= {6'd0, r_detect_reg};
      end else begin
        slot_npre_reg[r_slot] <= slot_npre_reg[r_slot] + 7'd1;
        slot_ndet_reg[r_slot] <= slot_ndet_reg[r_slot] + {6'd0, r_detect_reg};
      end
    end
    if (f_live) begin
      slot_noise_reg[f_slot] <= f_noise_reg;
      slot_exp_reg[f_slot]   <= f_exp_reg;
    end
  end

  assign ev_drop   = ev_drop_reg;
  assign rel_valid = rel_valid_reg;
  assign rel_tag   = rel_tag_reg;

  // report buffer with even and odd preamble entries in their own banks, the
  // write registered once more because the macro inputs are due early
  reg buf_we_even_reg;
  reg buf_we_odd_reg;
  reg [8:0] buf_wr_addr_reg;
  reg [63:0] buf_wr_data_reg;
  wire gen_rd_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_we_even_reg <= 1'b0;
      buf_we_odd_reg  <= 1'b0;
    end else begin
      buf_we_even_reg <= r_write && !r_pre_reg[0];
      buf_we_odd_reg  <= r_write && r_pre_reg[0];
    end
  end

  always @(posedge clk) begin
    buf_wr_addr_reg <= buf_wr_addr;
    buf_wr_data_reg <= r_entry;
  end

  wire [ 8:0] gen_rd_addr;
  wire [63:0] buf_even;
  wire [63:0] buf_odd;

  ipr_ram_dp #(
      .DEPTH(NSLOT * 32),
      .WIDTH(64)
  ) u_buf_even (
      .clk    (clk),
      .wr_en  (buf_we_even_reg),
      .wr_addr(buf_wr_addr_reg),
      .wr_data(buf_wr_data_reg),
      .rd_en  (gen_rd_en),
      .rd_addr(gen_rd_addr),
      .rd_data(buf_even)
  );

  ipr_ram_dp #(
      .DEPTH(NSLOT * 32),
      .WIDTH(64)
  ) u_buf_odd (
      .clk    (clk),
      .wr_en  (buf_we_odd_reg),
      .wr_addr(buf_wr_addr_reg),
      .wr_data(buf_wr_data_reg),
      .rd_en  (gen_rd_en),
      .rd_addr(gen_rd_addr),
      .rd_data(buf_odd)
  );

  // head token
  reg [1:0] head_state_reg;
  reg [TKW-1:0] head_tok_reg;
  reg [QW-1:0] head_pos_reg;
  reg head_owned_reg;
  reg head_err_reg;
  reg [3:0] head_reason_reg;
  reg [2:0] head_fo_reg;

  wire [TW-1:0] ht = head_tok_reg[`IPR_TK_TAG];
  wire head_accept = head_tok_reg[`IPR_TK_ACCEPT];
  wire head_dropped = drop_mark_reg[head_pos_reg];
  wire [2:0] head_fo_last = (3'd1 << head_tok_reg[`IPR_TK_FDM_LOG2]) - 3'd1;
  wire head_last = (head_fo_reg == head_fo_last);

  // prepared record
  reg prep_valid_reg;
  reg [DW-1:0] prep_hdr0_reg;
  reg [DW-1:0] prep_hdr1_reg;
  reg prep_use_buf_reg;
  reg [SW-1:0] prep_slot_reg;
  reg [6:0] prep_npre_reg;
  reg prep_free_slot_reg;
  reg prep_credit_reg;
  reg prep_release_reg;
  reg [TW-1:0] prep_tag_reg;

  wire launch;
  wire prep_take = (head_state_reg == H_RUN) && (!prep_valid_reg || launch);

  // record header from the token and the slot of this frequency occasion
  wire p_mapped = head_owned_reg && tag_mapped_reg[ht][head_fo_reg];
  wire [SW-1:0] p_slot = slot_map_reg[{ht, head_fo_reg}];
  wire p_use_buf = p_mapped && !head_err_reg;
  wire [6:0] p_ndet = p_use_buf ? slot_ndet_reg[p_slot] : 7'd0;
  wire [`IPR_POWER_W-1:0] p_noise = p_use_buf ? slot_noise_reg[p_slot] : {`IPR_POWER_W{1'b0}};
  wire [`IPR_EXP_W-1:0] p_exp = p_use_buf ? slot_exp_reg[p_slot] : {`IPR_EXP_W{1'b0}};
  wire [3:0] p_status = head_err_reg ? `IPR_RS_ERROR : `IPR_RS_OK;
  wire [3:0] p_reason = head_err_reg ? head_reason_reg : `IPR_RR_NONE;

  wire [31:0] p_word0 = {
    9'd0, p_ndet, 2'd0, head_tok_reg[`IPR_TK_FDM_LOG2], 1'b0, head_fo_reg, p_reason, p_status
  };
  wire [31:0] p_word1 = {head_tok_reg[`IPR_TK_DINDEX], head_tok_reg[`IPR_TK_COOKIE]};
  wire [31:0] p_word2 = {
    5'd0,
    head_tok_reg[`IPR_TK_NT],
    3'd0,
    head_tok_reg[`IPR_TK_LSYM],
    1'b0,
    head_tok_reg[`IPR_TK_NSLOT],
    head_tok_reg[`IPR_TK_SUBFRAME],
    head_tok_reg[`IPR_TK_SFN]
  };
  wire [31:0] p_word3 = {24'd0, head_tok_reg[`IPR_TK_SMASK]};
  wire [31:0] p_word5 = {{(32 - `IPR_EXP_W) {1'b0}}, p_exp};

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_wr_reg <= {(QW + 1) {1'b0}};
      tok_rd_reg <= {(QW + 1) {1'b0}};
      head_state_reg <= H_IDLE;
      head_pos_reg <= {QW{1'b0}};
      head_owned_reg <= 1'b0;
      head_err_reg <= 1'b0;
      head_reason_reg <= `IPR_RR_NONE;
      head_fo_reg <= 3'd0;
      prep_valid_reg <= 1'b0;
    end else begin
      if (tok_push) begin
        tok_wr_reg <= tok_wr_reg + 1'b1;
      end

      case (head_state_reg)
        H_IDLE: begin
          if (tok_rd_reg != tok_wr_reg) begin
            head_pos_reg   <= tok_rd_reg[QW-1:0];
            head_state_reg <= H_WAIT;
          end
        end
        H_WAIT: begin
          head_fo_reg <= 3'd0;
          if (!head_accept) begin
            head_owned_reg <= 1'b0;
            head_err_reg <= 1'b1;
            head_reason_reg <= head_tok_reg[`IPR_TK_REASON];
            head_state_reg <= H_RUN;
          end else if (head_dropped) begin
            head_owned_reg <= 1'b0;
            head_err_reg <= 1'b1;
            head_reason_reg <= `IPR_RR_DROPPED;
            head_state_reg <= H_RUN;
          end else if (done_reg[ht]) begin
            head_owned_reg <= 1'b1;
            head_err_reg <= st_ctx_bad[ht];
            head_reason_reg <= st_ctx_reason[4*ht+:4];
            head_state_reg <= H_RUN;
          end
        end
        H_RUN: begin
          if (prep_take) begin
            head_fo_reg <= head_fo_reg + 3'd1;
            if (head_last) begin
              tok_rd_reg <= tok_rd_reg + 1'b1;
              head_state_reg <= H_IDLE;
            end
          end
        end
        default: head_state_reg <= H_IDLE;
      endcase

      if (prep_take) begin
        prep_valid_reg <= 1'b1;
      end else if (launch) begin
        prep_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tok_push) begin
      tok_mem_reg[tok_wr_reg[QW-1:0]] <= tok_data;
    end
    if (head_state_reg == H_IDLE) begin
      head_tok_reg <= tok_mem_reg[tok_rd_reg[QW-1:0]];
    end
    if (prep_take) begin
      prep_hdr0_reg <= {p_word3, p_word2, p_word1, p_word0};
      prep_hdr1_reg <= {64'd0, p_word5, p_noise};
      prep_use_buf_reg <= p_use_buf;
      prep_slot_reg <= p_slot;
      prep_npre_reg <= p_use_buf ? slot_npre_reg[p_slot] : 7'd0;
      prep_free_slot_reg <= p_mapped;
      prep_credit_reg <= head_owned_reg && tag_started_reg[ht];
      prep_release_reg <= head_owned_reg && head_last;
      prep_tag_reg <= ht;
    end
  end

  // record launch: address, ring space and the burst limit
  reg awvalid_reg;
  reg [`IPR_AXI_AW-1:0] awaddr_reg;
  reg [15:0] issue_idx_reg;
  reg [15:0] prod_reg;
  reg [1:0] out_count_reg;
  reg gen_active_reg;
  reg wait_reg;

  wire [15:0] size_mask = ~(16'hFFFF << cfg_size_log2);
  wire [16:0] ring_size = 17'd1 << cfg_size_log2;
  wire [15:0] ring_used = issue_idx_reg - cfg_cons;
  reg ring_full_reg;
  wire [29:0] slot_addr = cfg_base[`IPR_AXI_AW-1:10] + {14'd0, issue_idx_reg & size_mask};

  assign launch = prep_valid_reg && !gen_active_reg && !awvalid_reg && (out_count_reg != 2'd2) && !soft_stop &&
      !ring_full_reg;

  // outstanding records, oldest at burst_head_reg
  reg burst_head_reg;
  reg [1:0] burst_release_reg;
  reg [TW-1:0] burst_tag_reg[0:1];
  reg ev_record_reg;
  reg ev_write_err_reg;
  reg bready_reg;

  assign b_fire = m_axi_bvalid && bready_reg;
  assign b_release = b_fire && burst_release_reg[burst_head_reg];
  assign b_release_tag = burst_tag_reg[burst_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
      awaddr_reg <= {`IPR_AXI_AW{1'b0}};
      issue_idx_reg <= 16'd0;
      prod_reg <= 16'd0;
      out_count_reg <= 2'd0;
      burst_head_reg <= 1'b0;
      burst_release_reg <= 2'b00;
      burst_tag_reg[0] <= {TW{1'b0}};
      burst_tag_reg[1] <= {TW{1'b0}};
      ev_record_reg <= 1'b0;
      ev_write_err_reg <= 1'b0;
      bready_reg <= 1'b0;
      wait_reg <= 1'b0;
      ring_full_reg <= 1'b1;
    end else begin
      bready_reg <= 1'b1;
      wait_reg <= prep_valid_reg && ring_full_reg;

      // the ring check is registered, which is safe because launches are at
      // least a record apart
      ring_full_reg <= ({1'b0, ring_used} >= ring_size);

      if (m_axi_awvalid && m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
      if (launch) begin
        awvalid_reg <= 1'b1;
        awaddr_reg <= {slot_addr, 10'd0};
        issue_idx_reg <= issue_idx_reg + 16'd1;
        burst_release_reg[burst_head_reg^out_count_reg[0]] <= prep_release_reg;
        burst_tag_reg[burst_head_reg^out_count_reg[0]] <= prep_tag_reg;
      end
      if (launch && !b_fire) begin
        out_count_reg <= out_count_reg + 2'd1;
      end else if (b_fire && !launch) begin
        out_count_reg <= out_count_reg - 2'd1;
      end

      // write responses, an error still counting the record as written
      ev_record_reg <= b_fire;
      ev_write_err_reg <= b_fire && (m_axi_bresp != RESP_OKAY);
      if (b_fire) begin
        prod_reg <= prod_reg + 16'd1;
        burst_head_reg <= !burst_head_reg;
      end
    end
  end

  // beat generator
  reg [5:0] gen_beat_reg;
  reg [DW-1:0] gen_hdr0_reg;
  reg [DW-1:0] gen_hdr1_reg;
  reg gen_use_buf_reg;
  reg [6:0] gen_npre_reg;
  reg beat_valid_reg;
  reg beat_last_reg;
  reg beat_header_reg;
  reg [DW-1:0] beat_hdr_reg;
  reg beat_zero_even_reg;
  reg beat_zero_odd_reg;

  wire [2:0] w_count;
  wire gen_fire = gen_active_reg && ({1'b0, w_count} + {3'd0, beat_valid_reg} < OUT_DEPTH);
  wire [4:0] gen_word = gen_beat_reg[4:0] - 5'd2;
  wire [6:0] gen_even = {1'b0, gen_word, 1'b0};
  wire [6:0] gen_odd = {1'b0, gen_word, 1'b1};

  assign gen_end = gen_fire && (gen_beat_reg == LAST_BEAT);
  assign gen_rd_en = gen_fire && (gen_beat_reg >= 6'd2) && gen_use_buf_reg;
  assign gen_rd_addr = {gen_slot_reg, gen_word};

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_active_reg <= 1'b0;
      gen_beat_reg   <= 6'd0;
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= gen_fire;
      if (launch) begin
        gen_active_reg <= 1'b1;
        gen_beat_reg   <= 6'd0;
      end else if (gen_fire) begin
        gen_beat_reg <= gen_beat_reg + 6'd1;
        if (gen_end) begin
          gen_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      gen_hdr0_reg <= prep_hdr0_reg;
      gen_hdr1_reg <= prep_hdr1_reg;
      gen_use_buf_reg <= prep_use_buf_reg;
      gen_slot_reg <= prep_slot_reg;
      gen_npre_reg <= prep_npre_reg;
      gen_free_slot_reg <= prep_free_slot_reg;
      gen_credit_reg <= prep_credit_reg;
    end
    if (gen_fire) begin
      beat_last_reg <= (gen_beat_reg == LAST_BEAT);
      beat_header_reg <= (gen_beat_reg < 6'd2);
      beat_hdr_reg <= gen_beat_reg[0] ? gen_hdr1_reg : gen_hdr0_reg;
      beat_zero_even_reg <= !gen_use_buf_reg || (gen_even >= gen_npre_reg);
      beat_zero_odd_reg <= !gen_use_buf_reg || (gen_odd >= gen_npre_reg);
    end
  end

  wire [DW-1:0] beat_data = beat_header_reg ? beat_hdr_reg :
      {beat_zero_odd_reg ? 64'd0 : buf_odd, beat_zero_even_reg ? 64'd0 : buf_even};

  // write beats
  wire w_valid;
  wire w_in_ready;
  wire [DW:0] w_data;

  ipr_fifo #(
      .WIDTH(DW + 1),
      .DEPTH(OUT_DEPTH)
  ) u_wfifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid_reg),
      .in_ready (w_in_ready),
      .in_data  ({beat_last_reg, beat_data}),
      .out_valid(w_valid),
      .out_ready(m_axi_wready),
      .out_data (w_data),
      .count    (w_count)
  );

  assign m_axi_awid = {`IPR_AXI_IDW{1'b0}};
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = AWLEN;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_awqos = 4'd0;
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_wdata = w_data[DW-1:0];
  assign m_axi_wlast = w_data[DW];
  assign m_axi_wstrb = {(DW / 8) {1'b1}};
  assign m_axi_wvalid = w_valid;
  assign m_axi_bready = bready_reg;

  assign st_prod = prod_reg;
  assign st_wait = wait_reg;
  assign ev_record = ev_record_reg;
  assign ev_write_err = ev_write_err_reg;
  assign axi_idle = (out_count_reg == 2'd0);

  // every burst uses id 0, and the w fifo has room by credit
  wire unused_ok = &{1'b0, m_axi_bid, cfg_base[9:0], w_in_ready};

endmodule
