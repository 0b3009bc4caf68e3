`include "ipr_defs.vh"

module ipr_det_sic (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   e_valid,
    input  wire [                 `IPR_TAG_W-1:0] e_tag,
    input  wire [                  `IPR_FO_W-1:0] e_fo,
    input  wire [           `IPR_PRE_INDEX_W-1:0] e_pre,
    input  wire                                   e_detect,
    input  wire [               `IPR_DELAY_W-1:0] e_delay,
    input  wire [               `IPR_POWER_W-1:0] e_power,
    input  wire [                   `IPR_K_W-1:0] e_k,
    input  wire                                   e_pass,
    input  wire                                   e_cand,
    input  wire [           `IPR_ROOT_SLOT_W-1:0] e_root,
    input  wire [            `IPR_PROF_BIN_W-1:0] e_bin,
    input  wire [              `IPR_POS256_W-1:0] e_pos,
    input  wire [                `IPR_PROF_W-1:0] e_raw_power,
    input  wire [                 `IPR_EXP_W-1:0] e_raw_exp,
    input  wire                                   e_fo_valid,
    input  wire [                 `IPR_TAG_W-1:0] e_fo_tag,
    input  wire [                  `IPR_FO_W-1:0] e_fo_index,
    input  wire [               `IPR_POWER_W-1:0] e_noise,
    input  wire [                 `IPR_EXP_W-1:0] e_exp,
    input  wire [                   `IPR_K_W-1:0] e_fo_k,
    input  wire                                   e_fo_pass,
    input  wire                                   e_occ_done,
    input  wire [                 `IPR_TAG_W-1:0] e_occ_tag,
    input  wire [                  `IPR_FO_W-1:0] canc_fo,
    output wire [                 `IPR_K_MAX-1:0] canc_hit,
    output wire [`IPR_K_MAX*`IPR_ROOT_SLOT_W-1:0] canc_root,
    output wire [ `IPR_K_MAX*`IPR_PROF_BIN_W-1:0] canc_bin,
    output wire [     `IPR_K_MAX*`IPR_PROF_W-1:0] canc_power,
    output wire [      `IPR_K_MAX*`IPR_EXP_W-1:0] canc_exp,
    output wire                                   sel_valid,
    input  wire                                   sel_ready,
    output wire [                 `IPR_TAG_W-1:0] sel_tag,
    output wire [                  `IPR_FO_W-1:0] sel_fo,
    output wire [            `IPR_SEL_SLOT_W-1:0] sel_slot,
    output wire                                   sel_hit,
    output wire [           `IPR_ROOT_SLOT_W-1:0] sel_root,
    output wire [              `IPR_POS256_W-1:0] sel_pos,
    output wire                                   sel_last,
    output wire                                   dr_valid,
    output wire [                 `IPR_TAG_W-1:0] dr_tag,
    output wire [                  `IPR_FO_W-1:0] dr_fo,
    output wire [           `IPR_PRE_INDEX_W-1:0] dr_pre,
    output wire                                   dr_detect,
    output wire                                   dr_cancel,
    output wire [               `IPR_DELAY_W-1:0] dr_delay,
    output wire [               `IPR_POWER_W-1:0] dr_power,
    output wire                                   dr_fo_valid,
    output wire [                 `IPR_TAG_W-1:0] dr_fo_tag,
    output wire [                  `IPR_FO_W-1:0] dr_fo_index,
    output wire [               `IPR_POWER_W-1:0] dr_noise,
    output wire [                 `IPR_EXP_W-1:0] dr_exp,
    output wire [               `IPR_POWER_W-1:0] dr_noise1,
    output wire [                 `IPR_EXP_W-1:0] dr_exp1,
    output wire                                   dr_occ_done,
    output wire [                 `IPR_TAG_W-1:0] dr_occ_tag
);

  localparam NC = `IPR_K_MAX;
  localparam NFO = 8;
  localparam KW = `IPR_K_W;
  localparam RW = `IPR_ROOT_SLOT_W;
  localparam BW = `IPR_PROF_BIN_W;
  localparam XW = `IPR_POS256_W;
  localparam PW = `IPR_PROF_W;
  localparam EW = `IPR_EXP_W;
  localparam DW = `IPR_DELAY_W;
  localparam QW = `IPR_POWER_W;
  localparam IW = `IPR_PRE_INDEX_W;
  localparam FW = `IPR_FO_W;

  integer slot;
  integer fo;

  wire first_entry = e_valid && (e_k != {KW{1'b0}}) && !e_pass;
  wire second_entry = e_valid && (e_k != {KW{1'b0}}) && e_pass;
  wire first_line = (e_fo_k != {KW{1'b0}}) && !e_fo_pass;
  wire second_line = (e_fo_k != {KW{1'b0}}) && e_fo_pass;

  // running choice of the frequency occasion, strongest first; a later
  // preamble passes an earlier one only when strictly stronger
  reg [NC-1:0] list_valid_reg;
  reg [IW-1:0] list_pre_reg[0:NC-1];
  reg [RW-1:0] list_root_reg[0:NC-1];
  reg [BW-1:0] list_bin_reg[0:NC-1];
  reg [XW-1:0] list_pos_reg[0:NC-1];
  reg [PW-1:0] list_raw_reg[0:NC-1];
  reg [EW-1:0] list_exp_reg[0:NC-1];
  reg [DW-1:0] list_delay_reg[0:NC-1];
  reg [QW-1:0] list_rep_reg[0:NC-1];
  reg [NC-1:0] beats;
  reg [NC-1:0] allowed;

  always @(*) begin
    for (slot = 0; slot < NC; slot = slot + 1) begin
      beats[slot]   = !list_valid_reg[slot] || (e_power > list_rep_reg[slot]);
      allowed[slot] = (slot < e_k);
    end
  end

  wire list_insert = first_entry && e_cand;

  always @(posedge clk) begin
    if (!rst_n) begin
      list_valid_reg <= {NC{1'b0}};
    end else if (e_fo_valid && first_line) begin
      list_valid_reg <= {NC{1'b0}};
    end else if (list_insert) begin
      list_valid_reg <= allowed & {list_valid_reg[NC-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (list_insert) begin
      for (slot = 0; slot < NC; slot = slot + 1) begin
        if (beats[slot] && (slot == 0 || !beats[slot-1])) begin
          list_pre_reg[slot]   <= e_pre;
          list_root_reg[slot]  <= e_root;
          list_bin_reg[slot]   <= e_bin;
          list_pos_reg[slot]   <= e_pos;
          list_raw_reg[slot]   <= e_raw_power;
          list_exp_reg[slot]   <= e_raw_exp;
          list_delay_reg[slot] <= e_delay;
          list_rep_reg[slot]   <= e_power;
        end else if (beats[slot]) begin
          list_pre_reg[slot]   <= list_pre_reg[slot-1];
          list_root_reg[slot]  <= list_root_reg[slot-1];
          list_bin_reg[slot]   <= list_bin_reg[slot-1];
          list_pos_reg[slot]   <= list_pos_reg[slot-1];
          list_raw_reg[slot]   <= list_raw_reg[slot-1];
          list_exp_reg[slot]   <= list_exp_reg[slot-1];
          list_delay_reg[slot] <= list_delay_reg[slot-1];
          list_rep_reg[slot]   <= list_rep_reg[slot-1];
        end
      end
    end
  end

  // selected slots and first-search line of every frequency occasion
  reg [NC-1:0] kept_hit_reg[0:NFO-1];
  reg [IW-1:0] kept_pre_reg[0:NFO-1][0:NC-1];
  reg [RW-1:0] kept_root_reg[0:NFO-1][0:NC-1];
  reg [BW-1:0] kept_bin_reg[0:NFO-1][0:NC-1];
  reg [XW-1:0] kept_pos_reg[0:NFO-1][0:NC-1];
  reg [PW-1:0] kept_raw_reg[0:NFO-1][0:NC-1];
  reg [EW-1:0] kept_exp_reg[0:NFO-1][0:NC-1];
  reg [DW-1:0] kept_delay_reg[0:NFO-1][0:NC-1];
  reg [QW-1:0] kept_rep_reg[0:NFO-1][0:NC-1];
  reg [QW-1:0] kept_noise_reg[0:NFO-1];
  reg [EW-1:0] kept_line_exp_reg[0:NFO-1];

  wire keep_line = e_fo_valid && first_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (fo = 0; fo < NFO; fo = fo + 1) begin
        kept_hit_reg[fo] <= {NC{1'b0}};
      end
    end else if (keep_line) begin
      kept_hit_reg[e_fo_index] <= list_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (keep_line) begin
      kept_noise_reg[e_fo_index]    <= e_noise;
      kept_line_exp_reg[e_fo_index] <= e_exp;
      for (slot = 0; slot < NC; slot = slot + 1) begin
        kept_pre_reg[e_fo_index][slot]   <= list_pre_reg[slot];
        kept_root_reg[e_fo_index][slot]  <= list_root_reg[slot];
        kept_bin_reg[e_fo_index][slot]   <= list_bin_reg[slot];
        kept_pos_reg[e_fo_index][slot]   <= list_pos_reg[slot];
        kept_raw_reg[e_fo_index][slot]   <= list_raw_reg[slot];
        kept_exp_reg[e_fo_index][slot]   <= list_exp_reg[slot];
        kept_delay_reg[e_fo_index][slot] <= list_delay_reg[slot];
        kept_rep_reg[e_fo_index][slot]   <= list_rep_reg[slot];
      end
    end
  end

  // slots to the canceller, F times K of them after the first search
  reg [FW:0] line_count_reg;
  reg sending_reg;
  reg [FW-1:0] send_fo_reg;
  reg [`IPR_SEL_SLOT_W-1:0] send_slot_reg;
  reg [FW:0] send_fos_reg;
  reg [KW-1:0] send_k_reg;
  reg [`IPR_TAG_W-1:0] send_tag_reg;
  wire send_slot_last = ({1'b0, send_slot_reg} == send_k_reg - 3'd1);
  wire send_last = send_slot_last && ({1'b0, send_fo_reg} == send_fos_reg - 4'd1);
  wire send_step = sending_reg && sel_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_count_reg <= {(FW + 1) {1'b0}};
      sending_reg    <= 1'b0;
    end else begin
      if (e_occ_done && first_line) begin
        line_count_reg <= {(FW + 1) {1'b0}};
        sending_reg    <= 1'b1;
      end else if (keep_line) begin
        line_count_reg <= line_count_reg + 4'd1;
      end
      if (send_step && send_last) begin
        sending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (e_occ_done && first_line) begin
      send_fo_reg   <= {FW{1'b0}};
      send_slot_reg <= {`IPR_SEL_SLOT_W{1'b0}};
      send_fos_reg  <= line_count_reg;
      send_k_reg    <= e_fo_k;
      send_tag_reg  <= e_occ_tag;
    end else if (send_step) begin
      send_slot_reg <= send_slot_last ? {`IPR_SEL_SLOT_W{1'b0}} : send_slot_reg + 2'd1;
      if (send_slot_last) begin
        send_fo_reg <= send_fo_reg + 3'd1;
      end
    end
  end

  // cancelled peaks of the profile in the mask
  genvar member;
  generate
    for (member = 0; member < NC; member = member + 1) begin : g_canc
      assign canc_root[member*RW+:RW]  = kept_root_reg[canc_fo][member];
      assign canc_bin[member*BW+:BW]   = kept_bin_reg[canc_fo][member];
      assign canc_power[member*PW+:PW] = kept_raw_reg[canc_fo][member];
      assign canc_exp[member*EW+:EW]   = kept_exp_reg[canc_fo][member];
    end
  endgenerate
  assign canc_hit = kept_hit_reg[canc_fo];

  // merge: a selected preamble keeps its first-search entry
  reg [NC-1:0] match;
  reg [DW-1:0] match_delay;
  reg [QW-1:0] match_power;

  always @(*) begin
    match_delay = {DW{1'b0}};
    match_power = {QW{1'b0}};
    for (slot = 0; slot < NC; slot = slot + 1) begin
      match[slot] = second_entry && kept_hit_reg[e_fo][slot] && (kept_pre_reg[e_fo][slot] == e_pre);
      if (match[slot]) begin
        match_delay = kept_delay_reg[e_fo][slot];
        match_power = kept_rep_reg[e_fo][slot];
      end
    end
  end

  wire cancelled = (match != {NC{1'b0}});

  assign sel_valid   = sending_reg;
  assign sel_tag     = send_tag_reg;
  assign sel_fo      = send_fo_reg;
  assign sel_slot    = send_slot_reg;
  assign sel_hit     = kept_hit_reg[send_fo_reg][send_slot_reg];
  assign sel_root    = kept_root_reg[send_fo_reg][send_slot_reg];
  assign sel_pos     = kept_pos_reg[send_fo_reg][send_slot_reg];
  assign sel_last    = send_last;

  assign dr_valid    = e_valid && !first_entry;
  assign dr_tag      = e_tag;
  assign dr_fo       = e_fo;
  assign dr_pre      = e_pre;
  assign dr_detect   = cancelled || e_detect;
  assign dr_cancel   = cancelled;
  assign dr_delay    = cancelled ? match_delay : e_delay;
  assign dr_power    = cancelled ? match_power : e_power;
  assign dr_fo_valid = e_fo_valid && !first_line;
  assign dr_fo_tag   = e_fo_tag;
  assign dr_fo_index = e_fo_index;
  assign dr_noise    = e_noise;
  assign dr_exp      = e_exp;
  assign dr_noise1   = second_line ? kept_noise_reg[e_fo_index] : {QW{1'b0}};
  assign dr_exp1     = second_line ? kept_line_exp_reg[e_fo_index] : {EW{1'b0}};
  assign dr_occ_done = e_occ_done && !first_line;
  assign dr_occ_tag  = e_occ_tag;

endmodule
