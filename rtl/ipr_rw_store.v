`include "ipr_defs.vh"

module ipr_rw_store #(
    parameter NSLOT = 16,
    parameter SW    = 4,
    parameter QW    = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        tok_push,
    input  wire [              QW-1:0] tok_pos,
    input  wire                        tok_accept,
    input  wire [      `IPR_TAG_W-1:0] tok_tag,
    input  wire [ `IPR_FDM_LOG2_W-1:0] tok_fdm,
    input  wire                        dr_valid,
    input  wire [      `IPR_TAG_W-1:0] dr_tag,
    input  wire [       `IPR_FO_W-1:0] dr_fo,
    input  wire [`IPR_PRE_INDEX_W-1:0] dr_pre,
    input  wire                        dr_detect,
    input  wire [    `IPR_DELAY_W-1:0] dr_delay,
    input  wire [    `IPR_POWER_W-1:0] dr_power,
    input  wire                        dr_cancel,
    input  wire                        dr_fo_valid,
    input  wire [      `IPR_TAG_W-1:0] dr_fo_tag,
    input  wire [       `IPR_FO_W-1:0] dr_fo_index,
    input  wire [    `IPR_POWER_W-1:0] dr_noise,
    input  wire [      `IPR_EXP_W-1:0] dr_exp,
    input  wire [    `IPR_POWER_W-1:0] dr_noise1,
    input  wire [      `IPR_EXP_W-1:0] dr_exp1,
    input  wire [       `IPR_NCTX-1:0] st_ctx_done,
    output wire [       `IPR_NCTX-1:0] ctx_done,
    output wire                        drop_set,
    output wire [              QW-1:0] drop_pos,
    input  wire [      `IPR_TAG_W-1:0] look_tag,
    input  wire [       `IPR_FO_W-1:0] look_fo,
    output wire                        look_mapped,
    output wire                        look_started,
    output wire [              SW-1:0] look_slot,
    output wire [     `IPR_NPRE_W-1:0] look_npre,
    output wire [     `IPR_NPRE_W-1:0] look_ndet,
    output wire [    `IPR_POWER_W-1:0] look_noise,
    output wire [      `IPR_EXP_W-1:0] look_exp,
    output wire [    `IPR_POWER_W-1:0] look_noise1,
    output wire [      `IPR_EXP_W-1:0] look_exp1,
    input  wire                        buf_rd_en,
    input  wire [`IPR_RBUF_ADDR_W-1:0] buf_rd_addr,
    output wire [     `IPR_AXI_DW-1:0] buf_rd_data,
    input  wire                        slot_return,
    input  wire [              SW-1:0] return_slot,
    input  wire                        credit_return,
    input  wire                        b_release,
    input  wire [      `IPR_TAG_W-1:0] b_release_tag,
    output wire                        rel_valid,
    output wire [      `IPR_TAG_W-1:0] rel_tag,
    output wire                        ev_drop
);

  localparam TW = `IPR_TAG_W;
  localparam NC = `IPR_NCTX;

  integer i;

  // occasion state by tag
  reg [`IPR_FDM_LOG2_W-1:0] tag_fdm_reg[0:NC-1];
  reg [QW-1:0] tag_seq_reg[0:NC-1];
  reg [NC-1:0] tag_started_reg;
  reg [NC-1:0] tag_dropped_reg;
  reg [7:0] tag_mapped_reg[0:NC-1];
  reg [SW-1:0] slot_map_reg[0:NC*8-1];

  // record slots of the buffer
  reg [`IPR_NPRE_W-1:0] slot_npre_reg[0:NSLOT-1];
  reg [`IPR_NPRE_W-1:0] slot_ndet_reg[0:NSLOT-1];
  reg [`IPR_POWER_W-1:0] slot_noise_reg[0:NSLOT-1];
  reg [`IPR_EXP_W-1:0] slot_exp_reg[0:NSLOT-1];
  reg [`IPR_POWER_W-1:0] slot_noise1_reg[0:NSLOT-1];
  reg [`IPR_EXP_W-1:0] slot_exp1_reg[0:NSLOT-1];
  reg [SW-1:0] free_list_reg[0:NSLOT-1];
  reg [SW-1:0] free_head_reg;
  reg [SW-1:0] free_tail_reg;
  reg [SW:0] credit_reg;

  // registered detector results
  reg r_valid_reg;
  reg [TW-1:0] r_tag_reg;
  reg [`IPR_FO_W-1:0] r_fo_reg;
  reg [`IPR_PRE_INDEX_W-1:0] r_pre_reg;
  reg r_detect_reg;
  reg [`IPR_DELAY_W-1:0] r_delay_reg;
  reg [`IPR_POWER_W-1:0] r_power_reg;
  reg r_cancel_reg;
  reg f_valid_reg;
  reg [TW-1:0] f_tag_reg;
  reg [`IPR_FO_W-1:0] f_index_reg;
  reg [`IPR_POWER_W-1:0] f_noise_reg;
  reg [`IPR_EXP_W-1:0] f_exp_reg;
  reg [`IPR_POWER_W-1:0] f_noise1_reg;
  reg [`IPR_EXP_W-1:0] f_exp1_reg;
  reg [NC-1:0] done_reg;
  reg ev_drop_reg;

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
  wire [63:0] r_entry = r_detect_reg ? {r_power_reg, r_delay_reg, 6'd0, r_cancel_reg, 1'b1} : 64'd0;
  wire [`IPR_RBUF_ADDR_W-1:0] buf_wr_addr = {r_slot, r_pre_reg[5:1]};

  wire f_live = f_valid_reg && tag_started_reg[f_tag_reg] && tag_mapped_reg[f_tag_reg][f_index_reg];
  wire [SW-1:0] f_slot = slot_map_reg[{f_tag_reg, f_index_reg}];

  // early release of dropped occasions, after the release of a record
  reg rel_valid_reg;
  reg [TW-1:0] rel_tag_reg;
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
    r_cancel_reg <= dr_cancel;
    f_tag_reg <= dr_fo_tag;
    f_index_reg <= dr_fo_index;
    f_noise_reg <= dr_noise;
    f_exp_reg <= dr_exp;
    f_noise1_reg <= dr_noise1;
    f_exp1_reg <= dr_exp1;
  end

  // occasion state
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_started_reg <= {NC{1'b0}};
      tag_dropped_reg <= {NC{1'b0}};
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
      if (tok_push && tok_accept) begin
        tag_fdm_reg[tok_tag] <= tok_fdm;
        tag_seq_reg[tok_tag] <= tok_pos;
        tag_started_reg[tok_tag] <= 1'b0;
        tag_dropped_reg[tok_tag] <= 1'b0;
        tag_mapped_reg[tok_tag] <= 8'd0;
      end

      if (r_start) begin
        tag_started_reg[rt] <= 1'b1;
      end
      if (r_drop) begin
        tag_dropped_reg[rt] <= 1'b1;
      end
      if (r_open) begin
        tag_mapped_reg[rt][r_fo_reg] <= 1'b1;
        free_head_reg <= free_head_reg + 1'b1;
      end

      // buffer credit and free slots
      credit_reg <= credit_reg - (r_start ? r_need : {(SW + 1) {1'b0}}) + {{SW{1'b0}}, credit_return};
      if (slot_return) begin
        free_list_reg[free_tail_reg] <= return_slot;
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
      slot_exp_reg[f_slot] <= f_exp_reg;
      slot_noise1_reg[f_slot] <= f_noise1_reg;
      slot_exp1_reg[f_slot] <= f_exp1_reg;
    end
  end

  assign ctx_done = done_reg;
  assign drop_set = r_drop;
  assign drop_pos = tag_seq_reg[rt];
  assign ev_drop = ev_drop_reg;
  assign rel_valid = rel_valid_reg;
  assign rel_tag = rel_tag_reg;

  // slot of a frequency occasion for the record header
  assign look_mapped = tag_mapped_reg[look_tag][look_fo];
  assign look_started = tag_started_reg[look_tag];
  assign look_slot = slot_map_reg[{look_tag, look_fo}];
  assign look_npre = slot_npre_reg[look_slot];
  assign look_ndet = slot_ndet_reg[look_slot];
  assign look_noise = slot_noise_reg[look_slot];
  assign look_exp = slot_exp_reg[look_slot];
  assign look_noise1 = slot_noise1_reg[look_slot];
  assign look_exp1 = slot_exp1_reg[look_slot];

  // report buffer, one beat of an even and an odd entry a word, two beats a
  // row of the one-port array
  reg pair_valid_reg;
  reg [63:0] pair_entry_reg;
  reg [`IPR_RBUF_ADDR_W-1:0] pair_addr_reg;
  reg buf_we_reg;
  reg [`IPR_RBUF_ADDR_W-1:0] buf_wr_addr_reg;
  reg [`IPR_AXI_DW-1:0] buf_wr_data_reg;
  reg fo_end_reg;
  reg fo_flush_reg;
  reg row_open_reg;
  wire buf_flush = fo_flush_reg && row_open_reg;
  wire pair_write = r_write && r_pre_reg[0];
  wire pair_close = f_live && pair_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
      buf_we_reg <= 1'b0;
      fo_end_reg <= 1'b0;
      fo_flush_reg <= 1'b0;
      row_open_reg <= 1'b0;
    end else begin
      if (r_write && !r_pre_reg[0]) begin
        pair_valid_reg <= 1'b1;
      end else if (pair_write || pair_close) begin
        pair_valid_reg <= 1'b0;
      end
      buf_we_reg   <= pair_write || pair_close;
      fo_end_reg   <= f_live;
      fo_flush_reg <= fo_end_reg;

      // a half row is written by the flush at the end of its occasion
      if (buf_we_reg) begin
        row_open_reg <= !buf_wr_addr_reg[0];
      end else if (buf_flush) begin
        row_open_reg <= 1'b0;
      end
    end
  end

  // An odd NPRE leaves the last even entry waiting, and the end of its
  // frequency occasion writes it with a zero odd entry. The flush of a half
  // row follows two clocks after the end, ahead of the first write of the
  // next occasion, which needs its first two results.
  always @(posedge clk) begin
    if (r_write && !r_pre_reg[0]) begin
      pair_entry_reg <= r_entry;
      pair_addr_reg  <= buf_wr_addr;
    end
    if (pair_write) begin
      buf_wr_addr_reg <= buf_wr_addr;
      buf_wr_data_reg <= {r_entry, pair_entry_reg};
    end else begin
      buf_wr_addr_reg <= pair_addr_reg;
      buf_wr_data_reg <= {64'd0, pair_entry_reg};
    end
  end

  ipr_ram_pair #(
      .DEPTH   (NSLOT * 32),
      .WIDTH   (128),
      .READ_LAT(2),
      .SHAPE   ("256x128")
  ) u_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (buf_we_reg),
      .wr_addr (buf_wr_addr_reg),
      .wr_data (buf_wr_data_reg),
      .wr_flush(buf_flush),
      .rd_en   (buf_rd_en),
      .rd_addr (buf_rd_addr),
      .rd_data (buf_rd_data)
  );

endmodule
