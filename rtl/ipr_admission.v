`include "ipr_defs.vh"

module ipr_admission (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           soft_stop,
    input  wire                           desc_valid,
    output wire                           desc_ready,
    input  wire [        `IPR_AXI_DW-1:0] desc_data,
    input  wire                           desc_last,
    input  wire [  `IPR_RING_INDEX_W-1:0] desc_index,
    // alpha, beta and gamma of the shadow set are taken at the arm point instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `IPR_SH_W-1:0] shadow_act,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                           tm_locked,
    input  wire                           tm_jump,
    input  wire [        `IPR_TIME_W-1:0] tm_count,
    input  wire [         `IPR_SFN_W-1:0] tm_sfn,
    input  wire [`IPR_FRAME_SAMPLE_W-1:0] tm_fsample,
    input  wire                           ctx_free_valid,
    input  wire [         `IPR_TAG_W-1:0] ctx_free_tag,
    output reg                            ctx_wr,
    output reg  [         `IPR_TAG_W-1:0] ctx_tag,
    output reg  [          `IPR_CX_W-1:0] ctx_hdr,
    output reg                            rt_we,
    output reg  [     `IPR_RT_ADDR_W-1:0] rt_addr,
    output reg  [          `IPR_RT_W-1:0] rt_data,
    output reg                            rt_flush,
    output reg                            pt_we,
    output reg  [     `IPR_PT_ADDR_W-1:0] pt_addr,
    output reg  [          `IPR_PT_W-1:0] pt_data,
    output reg                            pt_flush,
    output wire                           tok_valid,
    input  wire                           tok_ready,
    output wire [          `IPR_TK_W-1:0] tok_data,
    output wire                           arm_valid,
    input  wire                           arm_ready,
    output wire [         `IPR_TAG_W-1:0] arm_tag,
    output wire [        `IPR_TIME_W-1:0] arm_time,
    input  wire                           arm_fire,
    input  wire                           cancel_valid,
    output reg                            ev_accept,
    output reg                            ev_reject,
    output wire                           adm_idle
);

  localparam TW = `IPR_TIME_W;
  localparam GW = `IPR_TAG_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HEAD = 3'd1;
  localparam [2:0] ST_GATE = 3'd2;
  localparam [2:0] ST_TABLE = 3'd3;
  localparam [2:0] ST_DECIDE = 3'd4;

  localparam [5:0] BEAT_PRE = 6'd12;

  localparam END_DEPTH = 16;
  localparam END_PTR_W = 5;

  // shadow values
  wire [`IPR_TOFFSET_W-1:0] timing_offset = shadow_act[`IPR_SH_TOFFSET];
  wire [`IPR_LIMIT_W-1:0] limit_short = shadow_act[`IPR_SH_LIM_SHORT];
  wire [`IPR_LIMIT_W-1:0] limit_long = shadow_act[`IPR_SH_LIM_LONG];
  wire [`IPR_FABRIC_W-1:0] fabric_allow = shadow_act[`IPR_SH_FABRIC];

  reg [2:0] state_reg;
  reg [5:0] beat_reg;
  reg [`IPR_DESC_WORD_W-1:0] word0_reg;
  reg [`IPR_DESC_WORD_W-1:0] word1_reg;
  reg [`IPR_DESC_WORD_W-1:0] word2_reg;
  reg [`IPR_DESC_WORD_W-1:0] word3_reg;
  reg [`IPR_DESC_WORD_W-1:0] word4_reg;
  reg [`IPR_DESC_WORD_W-1:0] nco_reg;
  reg [4*`IPR_DESC_WORD_W-1:0] bin_reg;
  reg [`IPR_RING_INDEX_W-1:0] index_reg;
  reg header_loaded_reg;
  reg jump_reg;

  reg [`IPR_AXI_DW-1:0] unpack_reg;
  reg [3:0] unpack_left_reg;
  reg [5:0] unpack_slot_reg;
  reg unpack_pre_reg;
  reg last_seen_reg;

  reg entry_valid_reg;
  reg entry_pre_reg;
  reg [5:0] entry_slot_reg;
  reg [`IPR_PT_W-1:0] entry_reg;
  reg [`IPR_ROOT_SLOT_W-1:0] prev_root_reg;
  reg table_bad_reg;
  reg write_en_reg;
  reg [GW-1:0] tag_reg;
  reg late_sticky_reg;
  reg late_wait_reg;
  reg order_sticky_reg;

  reg late_reg;
  reg order_reg;
  reg [TW-1:0] arm_early_reg;
  reg order_valid_reg;
  reg [TW-1:0] order_end_reg;
  reg armed_valid_reg;
  reg [TW-1:0] armed_end_reg;

  wire beat_fire = desc_valid && desc_ready;

  // header fields
  wire [`IPR_FDM_LOG2_W-1:0] fdm_log2 = word0_reg[`IPR_D0_FDM_LOG2];
  wire [`IPR_NROOT_W-1:0] nroot = word1_reg[`IPR_D1_NROOT];
  wire [`IPR_NPRE_W-1:0] npre = word1_reg[`IPR_D1_NPRE];

  // occasion timing
  wire timing_start = (beat_fire && state_reg == ST_HEAD && beat_reg == 6'd2) ||
      (jump_reg && header_loaded_reg);
  wire timing_done;
  wire timing_invalid;
  wire timing_past;
  wire timing_region;
  wire long_class;
  wire [`IPR_DEC_W-1:0] dec;
  wire [`IPR_FFT_LOG2_W-1:0] fft_log2;
  wire [`IPR_FFT_LOG2_W-1:0] ifft_log2;
  wire [`IPR_SEQ_LEN_W-1:0] seq_len;
  wire [`IPR_LSYM_W-1:0] lsym;
  wire [`IPR_KEPT_W-1:0] kept;
  wire [TW-1:0] occ_arm;
  wire [TW-1:0] occ_seq;
  wire [TW-1:0] occ_last;
  wire [TW-1:0] occ_order_end;

  ipr_adm_timing u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (timing_start),
      .word0        (word0_reg),
      .word1        (word1_reg),
      .word2        (word2_reg),
      .word3        (word3_reg),
      .word4        (word4_reg),
      .bin_words    (bin_reg),
      .timing_offset(timing_offset),
      .tm_count     (tm_count),
      .tm_sfn       (tm_sfn),
      .tm_fsample   (tm_fsample),
      .done         (timing_done),
      .invalid      (timing_invalid),
      .frame_past   (timing_past),
      .region_fail  (timing_region),
      .long_class   (long_class),
      .dec          (dec),
      .fft_log2     (fft_log2),
      .ifft_log2    (ifft_log2),
      .seq_len      (seq_len),
      .lsym         (lsym),
      .kept         (kept),
      .arm_time     (occ_arm),
      .seq_time     (occ_seq),
      .last_time    (occ_last),
      .order_end    (occ_order_end)
  );

  // latency bound
  reg timing_done_reg;
  reg [`IPR_TABLE_WINDOWS_W-1:0] last_windows_reg;
  reg [`IPR_TABLE_WINDOWS_W-1:0] root_windows_reg;
  reg [`IPR_TABLE_WINDOWS_W-1:0] most_windows_reg;
  wire windows_final;
  wire bound_start = timing_done && !timing_done_reg;
  wire bound_header_done;
  wire bound_done;
  wire bound_over;
  wire [`IPR_CYCLE_W-1:0] bound;
  wire store_half;
  wire store_double;
  wire push;
  wire accept;

  ipr_adm_bound u_bound (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (timing_start),
      .start        (bound_start),
      .last_time    (occ_last),
      .dec          (dec),
      .fft_log2     (fft_log2),
      .ifft_log2    (ifft_log2),
      .fdm_log2     (fdm_log2),
      .nroot        (nroot),
      .smask        (word0_reg[`IPR_D0_SMASK]),
      .lcode        (word0_reg[`IPR_D0_LCODE]),
      .cancel_count (word0_reg[`IPR_D0_K]),
      .long_class   (long_class),
      .limit_short  (limit_short),
      .limit_long   (limit_long),
      .fabric_allow (fabric_allow),
      .tm_count     (tm_count),
      .last_windows (last_windows_reg),
      .most_windows (most_windows_reg),
      .windows_final(windows_final),
      .commit       (push && accept),
      .reject       (push && !accept),
      .header_done  (bound_header_done),
      .done         (bound_done),
      .bound        (bound),
      .over         (bound_over),
      .store_half   (store_half),
      .store_double (store_double)
  );

  // beat intake
  wire unpack_free = unpack_left_reg <= 4'd1;
  wire header_reject = timing_invalid || timing_region || late_reg || order_reg || bound_over;
  wire gate_pass = ctx_free_valid || (bound_header_done && header_reject);

  assign desc_ready = !soft_stop && (state_reg == ST_IDLE || state_reg == ST_HEAD ||
      (state_reg == ST_TABLE && unpack_free && !last_seen_reg));


  // used entries of a table beat
  wire [`IPR_ROOT_SLOT_W-1:0] root_base = {beat_reg[2:0] - 3'd4, 3'd0};
  wire [`IPR_PRE_INDEX_W-1:0] pre_base = {beat_reg[4:0] - 5'd12, 1'b0};
  wire [`IPR_NROOT_W-1:0] root_rest = nroot - {1'b0, root_base};
  wire [`IPR_NPRE_W-1:0] pre_rest = npre - {1'b0, pre_base};
  reg [3:0] beat_used;

  always @(*) begin
    if (beat_reg < BEAT_PRE) begin
      if (nroot <= {1'b0, root_base}) beat_used = 4'd0;
      else if (root_rest >= 7'd8) beat_used = 4'd8;
      else beat_used = root_rest[3:0];
    end else begin
      if (npre <= {1'b0, pre_base}) beat_used = 4'd0;
      else if (pre_rest >= 7'd2) beat_used = 4'd2;
      else beat_used = 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      beat_reg <= 6'd0;
      header_loaded_reg <= 1'b0;
      last_seen_reg <= 1'b0;
      write_en_reg <= 1'b0;
      late_sticky_reg <= 1'b0;
      order_sticky_reg <= 1'b0;
      unpack_left_reg <= 4'd0;
      jump_reg <= 1'b0;
      timing_done_reg <= 1'b0;
    end else begin
      jump_reg <= tm_jump;
      timing_done_reg <= timing_done;

      if (beat_fire) beat_reg <= beat_reg + 6'd1;

      case (state_reg)
        ST_IDLE: begin
          if (beat_fire) state_reg <= ST_HEAD;
        end
        ST_HEAD: begin
          if (beat_fire && beat_reg == 6'd2) header_loaded_reg <= 1'b1;
          if (beat_fire && beat_reg == 6'd3) state_reg <= ST_GATE;
        end
        ST_GATE: begin
          // a descriptor that passes without a context keeps the verdict
          // that let it pass, because a time jump can move the order
          // reference after its tables went unwritten
          if (gate_pass) begin
            state_reg <= ST_TABLE;
            write_en_reg <= ctx_free_valid;
            late_sticky_reg <= !ctx_free_valid && late_reg;
            order_sticky_reg <= !ctx_free_valid && order_reg;
          end
        end
        ST_TABLE: begin
          if (beat_fire && desc_last) last_seen_reg <= 1'b1;
          if (last_seen_reg && unpack_left_reg == 4'd0) state_reg <= ST_DECIDE;
        end
        default: begin
          if (push) begin
            state_reg <= ST_IDLE;
            beat_reg <= 6'd0;
            header_loaded_reg <= 1'b0;
            last_seen_reg <= 1'b0;
            write_en_reg <= 1'b0;
            late_sticky_reg <= 1'b0;
            order_sticky_reg <= 1'b0;
          end
        end
      endcase

      if (beat_fire && state_reg == ST_TABLE) unpack_left_reg <= beat_used;
      else if (unpack_left_reg != 4'd0) unpack_left_reg <= unpack_left_reg - 4'd1;
    end
  end

  // header capture and context tag
  always @(posedge clk) begin
    if (beat_fire && state_reg == ST_IDLE) begin
      word0_reg <= desc_data[31:0];
      word1_reg <= desc_data[63:32];
      word2_reg <= desc_data[95:64];
      word3_reg <= desc_data[127:96];
      index_reg <= desc_index;
    end
    if (beat_fire && state_reg == ST_HEAD && beat_reg == 6'd1) begin
      word4_reg <= desc_data[31:0];
      nco_reg <= desc_data[95:64];
      bin_reg[31:0] <= desc_data[127:96];
    end
    if (beat_fire && state_reg == ST_HEAD && beat_reg == 6'd2) begin
      bin_reg[127:32] <= desc_data[95:0];
    end
    if (state_reg == ST_GATE) tag_reg <= ctx_free_tag;
  end

  // table unpacking, one entry a cycle
  always @(posedge clk) begin
    if (beat_fire && state_reg == ST_TABLE) begin
      unpack_reg <= desc_data;
      unpack_slot_reg <= (beat_reg < BEAT_PRE) ? root_base : pre_base;
      unpack_pre_reg <= beat_reg >= BEAT_PRE;
    end else if (unpack_left_reg != 4'd0) begin
      unpack_reg <= unpack_pre_reg ? {64'd0, unpack_reg[127:64]} : {16'd0, unpack_reg[127:16]};
      unpack_slot_reg <= unpack_slot_reg + 6'd1;
    end
    entry_reg <= unpack_pre_reg ? unpack_reg[63:0] : {48'd0, unpack_reg[15:0]};
    entry_slot_reg <= unpack_slot_reg;
    entry_pre_reg <= unpack_pre_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= unpack_left_reg != 4'd0;
    end
  end

  // table checks
  wire [`IPR_SEQ_LEN_W-1:0] entry_u = entry_reg[`IPR_RT_U];
  wire [`IPR_ROOT_SLOT_W-1:0] entry_root = entry_reg[`IPR_PT_ROOT];
  wire [`IPR_SEQ_LEN_W-1:0] entry_cv = entry_reg[`IPR_PT_CV];
  wire [`IPR_SEQ_LEN_W-1:0] entry_ncs = entry_reg[`IPR_PT_NCS];
  wire [1:0] entry_nalias = entry_reg[`IPR_PT_NALIAS];
  wire [`IPR_SEQ_LEN_W-1:0] entry_alias0 = entry_reg[`IPR_PT_ALIAS0];
  wire [`IPR_SEQ_LEN_W-1:0] entry_alias1 = entry_reg[`IPR_PT_ALIAS1];

  wire root_bad = entry_u == 11'd0 || entry_u >= seq_len;
  wire pre_bad = {1'b0, entry_root} >= nroot ||
      (entry_slot_reg != 6'd0 && entry_root < prev_root_reg) ||
      entry_cv >= seq_len || entry_ncs > seq_len || entry_nalias == 2'd3 ||
      (entry_nalias != 2'd0 && entry_alias0 >= seq_len) ||
      (entry_nalias[1] && entry_alias1 >= seq_len);

  always @(posedge clk) begin
    if (!rst_n) begin
      table_bad_reg <= 1'b0;
    end else if (push) begin
      table_bad_reg <= 1'b0;
    end else if (entry_valid_reg) begin
      table_bad_reg <= table_bad_reg || (entry_pre_reg ? pre_bad : root_bad);
    end
    if (entry_valid_reg && entry_pre_reg) prev_root_reg <= entry_root;
  end

  // windows of the last root
  reg [`IPR_NROOT_W-1:0] last_root_reg;
  wire [`IPR_TABLE_WINDOWS_W-1:0] entry_windows = 9'd1 + {7'd0, entry_nalias};
  wire entry_last_root = entry_valid_reg && entry_pre_reg && {1'b0, entry_root} == last_root_reg;

  always @(posedge clk) begin
    last_root_reg <= nroot - 7'd1;
    if (!rst_n) begin
      last_windows_reg <= 9'd0;
    end else if (push) begin
      last_windows_reg <= 9'd0;
    end else if (entry_last_root) begin
      last_windows_reg <= last_windows_reg + entry_windows;
    end
  end

  // windows of the largest root
  // the table check rejects a table whose roots are not in order, so a run
  // of one root slot holds all its windows
  wire entry_same_root = entry_slot_reg != 6'd0 && entry_root == prev_root_reg;
  wire [`IPR_TABLE_WINDOWS_W-1:0] root_windows_next = (entry_same_root ? root_windows_reg : 9'd0) + entry_windows;

  always @(posedge clk) begin
    if (!rst_n) begin
      root_windows_reg <= 9'd0;
      most_windows_reg <= 9'd0;
    end else if (push) begin
      root_windows_reg <= 9'd0;
      most_windows_reg <= 9'd0;
    end else if (entry_valid_reg && entry_pre_reg) begin
      root_windows_reg <= root_windows_next;
      if (root_windows_next > most_windows_reg) most_windows_reg <= root_windows_next;
    end
  end

  // the count is complete once the last entry has left the check stage
  assign windows_final = state_reg == ST_DECIDE && !entry_valid_reg;

  // table writes into the free context
  // The tables buffer a half row, so the clock after an odd count's last
  // entry flushes it before another context can write there.
  always @(posedge clk) begin
    if (!rst_n) begin
      rt_we <= 1'b0;
      pt_we <= 1'b0;
      rt_flush <= 1'b0;
      pt_flush <= 1'b0;
    end else begin
      rt_we <= entry_valid_reg && !entry_pre_reg && write_en_reg;
      pt_we <= entry_valid_reg && entry_pre_reg && write_en_reg;
      rt_flush <= rt_we && !rt_addr[0] && {1'b0, rt_addr[5:0]} == nroot - 7'd1;
      pt_flush <= pt_we && !pt_addr[0] && {1'b0, pt_addr[5:0]} == npre - 7'd1;
    end
    rt_addr <= {tag_reg, entry_slot_reg};
    rt_data <= entry_reg[15:0];
    pt_addr <= {tag_reg, entry_slot_reg};
    pt_data <= entry_reg;
  end

  // ends of the occasions in the arm queue
  // every entry leaves the arm queue as exactly one arm_fire or cancel_valid,
  // in queue order, so these pointers follow it without a tag compare
  reg [TW-1:0] end_mem[0:END_DEPTH-1];
  reg [END_PTR_W-1:0] end_wr_reg;
  reg [END_PTR_W-1:0] end_rd_reg;
  wire end_push = arm_valid && arm_ready;
  wire end_pop = arm_fire || cancel_valid;

  always @(posedge clk) begin
    if (end_push) end_mem[end_wr_reg[END_PTR_W-2:0]] <= occ_order_end;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      end_wr_reg <= {END_PTR_W{1'b0}};
      end_rd_reg <= {END_PTR_W{1'b0}};
    end else begin
      if (end_push) end_wr_reg <= end_wr_reg + 1'b1;
      if (end_pop) end_rd_reg <= end_rd_reg + 1'b1;
    end
  end

  // a reference that the count has passed is dropped, which leaves the same
  // verdicts as holding it at the count and keeps the sign compare in range
  wire order_passed = $signed(order_end_reg - tm_count) < 0;
  wire armed_passed = $signed(armed_end_reg - tm_count) < 0;

  // live late and order verdicts
  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= 1'b1;
      order_reg <= 1'b0;
      order_valid_reg <= 1'b0;
      armed_valid_reg <= 1'b0;
    end else begin
      late_reg  <= !tm_locked || timing_past || $signed(arm_early_reg - tm_count) < 0;
      order_reg <= order_valid_reg && $signed(occ_arm - order_end_reg) < 0;
      if (tm_jump) order_valid_reg <= armed_valid_reg;
      else if (push && accept) order_valid_reg <= 1'b1;
      else if (order_passed) order_valid_reg <= 1'b0;
      if (arm_fire) armed_valid_reg <= 1'b1;
      else if (armed_passed) armed_valid_reg <= 1'b0;
    end
    arm_early_reg <= occ_arm - 32'd64;
  end

  // A late verdict seen while the token waits is held until the push or a
  // time jump, because the sign of the arm test turns back after a wait of
  // 2^31 samples.
  always @(posedge clk) begin
    if (!rst_n) begin
      late_wait_reg <= 1'b0;
    end else if (push || tm_jump) begin
      late_wait_reg <= 1'b0;
    end else if (state_reg == ST_DECIDE && bound_done && late_reg) begin
      late_wait_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tm_jump) order_end_reg <= armed_end_reg;
    else if (push && accept) order_end_reg <= occ_order_end;
    if (arm_fire) armed_end_reg <= end_mem[end_rd_reg[END_PTR_W-2:0]];
  end

  // decision
  reg [`IPR_REASON_W-1:0] reason;

  always @(*) begin
    if (timing_invalid || table_bad_reg) reason = `IPR_RR_INVALID;
    else if (timing_region) reason = `IPR_RR_REGION;
    else if (late_reg || late_sticky_reg || late_wait_reg) reason = `IPR_RR_LATE;
    else if (order_reg || order_sticky_reg) reason = `IPR_RR_ORDER;
    else if (bound_over) reason = `IPR_RR_BUDGET;
    else reason = `IPR_RR_NONE;
  end

  // tok_valid and arm_valid rise only with their ready, so a late verdict
  // can still replace an accept while the queues are full
  wire decide_ready = state_reg == ST_DECIDE && bound_done && !entry_valid_reg &&
      !tm_jump && !jump_reg && !soft_stop;
  assign accept = reason == `IPR_RR_NONE;
  assign push = decide_ready && tok_ready && (arm_ready || !accept);

  assign tok_valid = push;
  assign tok_data[`IPR_TK_TAG] = accept ? tag_reg : {GW{1'b0}};
  assign tok_data[`IPR_TK_ACCEPT] = accept;
  assign tok_data[`IPR_TK_REASON] = reason;
  assign tok_data[`IPR_TK_FDM_LOG2] = fdm_log2;
  assign tok_data[`IPR_TK_SFN] = word2_reg[`IPR_D2_SFN];
  assign tok_data[`IPR_TK_SUBFRAME] = word2_reg[`IPR_D2_SUBFRAME];
  assign tok_data[`IPR_TK_NSLOT] = word2_reg[`IPR_D2_NSLOT];
  assign tok_data[`IPR_TK_LSYM] = (reason == `IPR_RR_INVALID) ? 5'd0 : lsym;
  assign tok_data[`IPR_TK_NT] = word2_reg[`IPR_D2_NT];
  assign tok_data[`IPR_TK_COOKIE] = word1_reg[`IPR_D1_COOKIE];
  assign tok_data[`IPR_TK_DINDEX] = index_reg;
  assign tok_data[`IPR_TK_SMASK] = word0_reg[`IPR_D0_SMASK];

  assign arm_valid = push && accept;
  assign arm_tag = tag_reg;
  assign arm_time = occ_arm;

  assign adm_idle = state_reg == ST_IDLE;

  // context header
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_wr <= 1'b0;
      ev_accept <= 1'b0;
      ev_reject <= 1'b0;
    end else begin
      ctx_wr <= push && accept;
      ev_accept <= push && accept;
      ev_reject <= push && !accept;
    end
    ctx_tag <= tag_reg;
    ctx_hdr <= {`IPR_CX_W{1'b0}};
    ctx_hdr[`IPR_CX_SCS] <= word0_reg[`IPR_D0_SCS];
    ctx_hdr[`IPR_CX_LCODE] <= word0_reg[`IPR_D0_LCODE];
    ctx_hdr[`IPR_CX_WIDE] <= word0_reg[`IPR_D0_WIDE];
    ctx_hdr[`IPR_CX_LONG] <= long_class;
    ctx_hdr[`IPR_CX_FDM_LOG2] <= fdm_log2;
    ctx_hdr[`IPR_CX_NREP] <= word0_reg[`IPR_D0_NREP];
    ctx_hdr[`IPR_CX_SMASK] <= word0_reg[`IPR_D0_SMASK];
    ctx_hdr[`IPR_CX_NROOT] <= nroot;
    ctx_hdr[`IPR_CX_NPRE] <= npre;
    ctx_hdr[`IPR_CX_DEC] <= dec;
    ctx_hdr[`IPR_CX_FFT_LOG2] <= fft_log2;
    ctx_hdr[`IPR_CX_IFFT_LOG2] <= ifft_log2;
    ctx_hdr[`IPR_CX_SFN] <= word2_reg[`IPR_D2_SFN];
    ctx_hdr[`IPR_CX_SUBFRAME] <= word2_reg[`IPR_D2_SUBFRAME];
    ctx_hdr[`IPR_CX_NSLOT] <= word2_reg[`IPR_D2_NSLOT];
    ctx_hdr[`IPR_CX_LSYM] <= lsym;
    ctx_hdr[`IPR_CX_NT] <= word2_reg[`IPR_D2_NT];
    ctx_hdr[`IPR_CX_COOKIE] <= word1_reg[`IPR_D1_COOKIE];
    ctx_hdr[`IPR_CX_DINDEX] <= index_reg;
    ctx_hdr[`IPR_CX_NCO] <= nco_reg;
    ctx_hdr[`IPR_CX_ARM_T] <= occ_arm;
    ctx_hdr[`IPR_CX_SEQ_T] <= occ_seq;
    ctx_hdr[`IPR_CX_LAST_T] <= occ_last;
    ctx_hdr[`IPR_CX_BOUND] <= (|bound[33:20]) ? 20'hfffff : bound[19:0];
    ctx_hdr[`IPR_CX_BIN0] <= bin_reg[12:0];
    ctx_hdr[`IPR_CX_BIN1] <= bin_reg[28:16];
    ctx_hdr[`IPR_CX_BIN2] <= bin_reg[44:32];
    ctx_hdr[`IPR_CX_BIN3] <= bin_reg[60:48];
    ctx_hdr[`IPR_CX_BIN4] <= bin_reg[76:64];
    ctx_hdr[`IPR_CX_BIN5] <= bin_reg[92:80];
    ctx_hdr[`IPR_CX_BIN6] <= bin_reg[108:96];
    ctx_hdr[`IPR_CX_BIN7] <= bin_reg[124:112];
    ctx_hdr[`IPR_CX_KEPT] <= kept;
    ctx_hdr[`IPR_CX_K] <= word0_reg[`IPR_D0_K];
    ctx_hdr[`IPR_CX_HALF] <= store_half;
    ctx_hdr[`IPR_CX_DOUBLE] <= store_double;
  end

endmodule
