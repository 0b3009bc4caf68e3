`include "ipr_defs.vh"

module ipr_rw_queue #(
    parameter SW = 4,
    parameter QW = 5
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               tok_valid,
    output wire                               tok_ready,
    input  wire [              `IPR_TK_W-1:0] tok_data,
    output wire                               tok_push,
    output wire [                     QW-1:0] tok_pos,
    input  wire                               drop_set,
    input  wire [                     QW-1:0] drop_pos,
    input  wire [              `IPR_NCTX-1:0] ctx_done,
    input  wire [              `IPR_NCTX-1:0] st_ctx_bad,
    input  wire [`IPR_NCTX*`IPR_REASON_W-1:0] st_ctx_reason,
    output wire [             `IPR_TAG_W-1:0] look_tag,
    output wire [              `IPR_FO_W-1:0] look_fo,
    input  wire                               look_mapped,
    input  wire                               look_started,
    input  wire [                     SW-1:0] look_slot,
    input  wire [            `IPR_NPRE_W-1:0] look_npre,
    input  wire [            `IPR_NPRE_W-1:0] look_ndet,
    input  wire [           `IPR_POWER_W-1:0] look_noise,
    input  wire [             `IPR_EXP_W-1:0] look_exp,
    input  wire [           `IPR_POWER_W-1:0] look_noise1,
    input  wire [             `IPR_EXP_W-1:0] look_exp1,
    output wire                               prep_valid,
    output wire [            `IPR_AXI_DW-1:0] prep_hdr0,
    output wire [            `IPR_AXI_DW-1:0] prep_hdr1,
    output wire                               prep_use_buf,
    output wire [                     SW-1:0] prep_slot,
    output wire [            `IPR_NPRE_W-1:0] prep_npre,
    output wire                               prep_free_slot,
    output wire                               prep_credit,
    output wire                               prep_release,
    output wire [             `IPR_TAG_W-1:0] prep_tag,
    input  wire                               launch
);

  localparam DW = `IPR_AXI_DW;
  localparam TW = `IPR_TAG_W;
  localparam TKW = `IPR_TK_W;
  localparam TOK_DEPTH = 1 << QW;

  // head states
  localparam [1:0] H_IDLE = 2'd0;
  localparam [1:0] H_WAIT = 2'd1;
  localparam [1:0] H_RUN = 2'd2;

  // token queue, drop marks kept by queue position
  reg [TKW-1:0] tok_mem_reg[0:TOK_DEPTH-1];
  reg [QW:0] tok_wr_reg;
  reg [QW:0] tok_rd_reg;
  reg [TOK_DEPTH-1:0] drop_mark_reg;

  wire tok_full = (tok_wr_reg[QW] != tok_rd_reg[QW]) && (tok_wr_reg[QW-1:0] == tok_rd_reg[QW-1:0]);

  assign tok_push  = tok_valid && !tok_full;
  assign tok_pos   = tok_wr_reg[QW-1:0];
  assign tok_ready = !tok_full;

  // head token
  reg [1:0] head_state_reg;
  reg [TKW-1:0] head_tok_reg;
  reg [QW-1:0] head_pos_reg;
  reg head_owned_reg;
  reg head_err_reg;
  reg [`IPR_REASON_W-1:0] head_reason_reg;
  reg [`IPR_FO_W-1:0] head_fo_reg;

  wire [TW-1:0] ht = head_tok_reg[`IPR_TK_TAG];
  wire head_accept = head_tok_reg[`IPR_TK_ACCEPT];
  wire head_dropped = drop_mark_reg[head_pos_reg];
  wire [`IPR_FO_W-1:0] head_fo_last = (3'd1 << head_tok_reg[`IPR_TK_FDM_LOG2]) - 3'd1;
  wire head_last = (head_fo_reg == head_fo_last);

  // prepared record
  reg prep_valid_reg;
  reg [DW-1:0] prep_hdr0_reg;
  reg [DW-1:0] prep_hdr1_reg;
  reg prep_use_buf_reg;
  reg [SW-1:0] prep_slot_reg;
  reg [`IPR_NPRE_W-1:0] prep_npre_reg;
  reg prep_free_slot_reg;
  reg prep_credit_reg;
  reg prep_release_reg;
  reg [TW-1:0] prep_tag_reg;

  wire prep_take = (head_state_reg == H_RUN) && (!prep_valid_reg || launch);

  // record header from the token and the slot of this frequency occasion
  assign look_tag = ht;
  assign look_fo  = head_fo_reg;

  wire p_mapped = head_owned_reg && look_mapped;
  wire p_use_buf = p_mapped && !head_err_reg;
  wire [`IPR_NPRE_W-1:0] p_ndet = p_use_buf ? look_ndet : 7'd0;
  wire [`IPR_POWER_W-1:0] p_noise = p_use_buf ? look_noise : {`IPR_POWER_W{1'b0}};
  wire [`IPR_EXP_W-1:0] p_exp = p_use_buf ? look_exp : {`IPR_EXP_W{1'b0}};
  wire [`IPR_POWER_W-1:0] p_noise1 = p_use_buf ? look_noise1 : {`IPR_POWER_W{1'b0}};
  wire [`IPR_EXP_W-1:0] p_exp1 = p_use_buf ? look_exp1 : {`IPR_EXP_W{1'b0}};
  wire [`IPR_STATUS_W-1:0] p_status = head_err_reg ? `IPR_RS_ERROR : `IPR_RS_OK;
  wire [`IPR_REASON_W-1:0] p_reason = head_err_reg ? head_reason_reg : `IPR_RR_NONE;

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
  wire [31:0] p_word7 = {{(32 - `IPR_EXP_W) {1'b0}}, p_exp1};

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_wr_reg <= {(QW + 1) {1'b0}};
      tok_rd_reg <= {(QW + 1) {1'b0}};
      drop_mark_reg <= {TOK_DEPTH{1'b0}};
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
        drop_mark_reg[tok_wr_reg[QW-1:0]] <= 1'b0;
      end
      if (drop_set) begin
        drop_mark_reg[drop_pos] <= 1'b1;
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
          end else if (ctx_done[ht]) begin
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
      prep_hdr1_reg <= {p_word7, p_noise1, p_word5, p_noise};
      prep_use_buf_reg <= p_use_buf;
      prep_slot_reg <= look_slot;
      prep_npre_reg <= p_use_buf ? look_npre : 7'd0;
      prep_free_slot_reg <= p_mapped;
      prep_credit_reg <= head_owned_reg && look_started;
      prep_release_reg <= head_owned_reg && head_last;
      prep_tag_reg <= ht;
    end
  end

  assign prep_valid = prep_valid_reg;
  assign prep_hdr0 = prep_hdr0_reg;
  assign prep_hdr1 = prep_hdr1_reg;
  assign prep_use_buf = prep_use_buf_reg;
  assign prep_slot = prep_slot_reg;
  assign prep_npre = prep_npre_reg;
  assign prep_free_slot = prep_free_slot_reg;
  assign prep_credit = prep_credit_reg;
  assign prep_release = prep_release_reg;
  assign prep_tag = prep_tag_reg;

endmodule
