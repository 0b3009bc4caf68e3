`include "ipr_defs.vh"

module ipr_detector (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     pf_valid,
    output wire                     pf_ready,
    input  wire [   `IPR_TAG_W-1:0] pf_tag,
    input  wire [              2:0] pf_fo,
    input  wire [              5:0] pf_root,
    input  wire [             11:0] pf_base,
    input  wire [              3:0] pf_log2n,
    input  wire [   `IPR_EXP_W-1:0] pf_exp,
    input  wire [             47:0] pf_sum,
    input  wire                     pf_last,
    output wire                     pf_done,
    output wire                     pb_rd_en,
    output wire [             11:0] pb_rd_addr,
    input  wire [4*`IPR_PROF_W-1:0] pb_rd_data,
    output wire [   `IPR_TAG_W-1:0] ctx_rd_tag,
    input  wire [    `IPR_CX_W-1:0] ctx_rd_hdr,
    input  wire [    `IPR_AX_W-1:0] ctx_rd_ax,
    output wire                     pt_rd_en,
    output wire [              9:0] pt_rd_addr,
    input  wire [    `IPR_PT_W-1:0] pt_rd_data,
    output wire                     dr_valid,
    output wire [   `IPR_TAG_W-1:0] dr_tag,
    output wire [              2:0] dr_fo,
    output wire [              5:0] dr_pre,
    output wire                     dr_detect,
    output wire [ `IPR_DELAY_W-1:0] dr_delay,
    output wire [ `IPR_POWER_W-1:0] dr_power,
    output wire                     dr_fo_valid,
    output wire [   `IPR_TAG_W-1:0] dr_fo_tag,
    output wire [              2:0] dr_fo_index,
    output wire [ `IPR_POWER_W-1:0] dr_noise,
    output wire [   `IPR_EXP_W-1:0] dr_exp,
    output wire                     dr_occ_done,
    output wire [   `IPR_TAG_W-1:0] dr_occ_tag
);

  localparam TW = `IPR_TAG_W;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [10:0] word_reg;
  reg [10:0] word_next;
  reg [10:0] words_reg;
  reg [11:0] base_reg;
  reg [TW-1:0] tag_reg;
  reg [2:0] fo_reg;
  reg last_reg;
  reg done_reg;

  always @(*) begin
    state_next = state_reg;
    word_next  = word_reg;
    case (state_reg)
      ST_IDLE: begin
        if (pf_valid) begin
          state_next = ST_READ;
          word_next  = 11'd0;
        end
      end
      ST_READ: begin
        word_next = word_reg + 11'd1;
        if (word_reg == words_reg - 11'd1) begin
          state_next = ST_DONE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      word_reg  <= 11'd0;
      done_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      word_reg  <= word_next;
      done_reg  <= (state_reg == ST_DONE);
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && pf_valid) begin
      base_reg  <= pf_base;
      words_reg <= 11'd1 << (pf_log2n - 4'd2);
      tag_reg   <= pf_tag;
      fo_reg    <= pf_fo;
      last_reg  <= pf_last;
    end
  end

  assign pf_ready    = (state_reg == ST_IDLE);
  assign pf_done     = done_reg;
  assign pb_rd_en    = (state_reg == ST_READ);
  assign pb_rd_addr  = base_reg + {1'b0, word_reg};
  assign ctx_rd_tag  = tag_reg;
  assign pt_rd_en    = 1'b0;
  assign pt_rd_addr  = 10'd0;
  assign dr_valid    = 1'b0;
  assign dr_tag      = tag_reg;
  assign dr_fo       = fo_reg;
  assign dr_pre      = 6'd0;
  assign dr_detect   = 1'b0;
  assign dr_delay    = {`IPR_DELAY_W{1'b0}};
  assign dr_power    = {`IPR_POWER_W{1'b0}};
  assign dr_fo_valid = 1'b0;
  assign dr_fo_tag   = tag_reg;
  assign dr_fo_index = fo_reg;
  assign dr_noise    = {`IPR_POWER_W{1'b0}};
  assign dr_exp      = {`IPR_EXP_W{1'b0}};
  assign dr_occ_done = done_reg & last_reg;
  assign dr_occ_tag  = tag_reg;

  wire unused_ok = &{1'b0, pf_root, pf_exp, pf_sum, pb_rd_data, ctx_rd_hdr, ctx_rd_ax, pt_rd_data};

endmodule
