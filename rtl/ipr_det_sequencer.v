`include "ipr_defs.vh"

module ipr_det_sequencer (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   pf_valid,
    output wire                   pf_ready,
    output wire                   accept,
    output wire [            2:0] accept_index,
    input  wire                   ctx_valid,
    input  wire [            2:0] fo_seq,
    input  wire [            2:0] emit_seq,
    input  wire                   prep_ready,
    input  wire                   prep_fo_first,
    input  wire                   prep_stop,
    input  wire [`IPR_NPRE_W-1:0] prep_next,
    input  wire                   prep_done,
    output wire                   prep_start,
    output wire [            2:0] prep_index,
    output wire [            1:0] prep_set,
    output wire [`IPR_NPRE_W-1:0] prep_first,
    output wire [            2:0] walk_index,
    input  wire                   scan_ready,
    input  wire                   scan_done,
    output wire                   pass_start,
    output wire [            2:0] pass_index,
    output wire                   pass_parity,
    output wire [            2:0] scan_index,
    input  wire                   noise_done,
    input  wire                   window_ready,
    input  wire                   window_release,
    output wire                   window_start,
    output wire [            2:0] window_index,
    output wire                   window_parity,
    input  wire                   collected,
    input  wire                   mask_ready,
    input  wire                   mask_done,
    output wire                   mask_start,
    output wire [            2:0] mask_index,
    output wire                   mask_parity,
    input  wire                   result_ready,
    input  wire [            2:0] result_fo_seq,
    input  wire                   result_end,
    output wire                   result_start,
    output wire [            2:0] result_index,
    output wire                   result_parity,
    output wire [            2:0] output_index
);

  localparam NREC = 8;
  // profiles are numbered modulo 16 and their records are kept by the low three bits
  localparam SEQ_W = 4;

  reg [SEQ_W-1:0] accept_seq_reg;
  reg [SEQ_W-1:0] prep_seq_reg;
  reg [SEQ_W-1:0] prepped_seq_reg;
  reg [SEQ_W-1:0] pass_seq_reg;
  reg [SEQ_W-1:0] scanned_seq_reg;
  reg [SEQ_W-1:0] noise_seq_reg;
  reg [SEQ_W-1:0] window_seq_reg;
  reg [SEQ_W-1:0] released_seq_reg;
  reg [SEQ_W-1:0] collected_seq_reg;
  reg [SEQ_W-1:0] mask_seq_reg;
  reg [SEQ_W-1:0] masked_seq_reg;
  reg [SEQ_W-1:0] result_seq_reg;
  reg [SEQ_W-1:0] resulted_seq_reg;
  reg [`IPR_NPRE_W-1:0] pre_ptr_reg;
  reg [1:0] set_next_reg;

  wire [SEQ_W-1:0] in_flight = accept_seq_reg - resulted_seq_reg;
  wire [2:0] fo_in_flight = fo_seq - emit_seq;

  // acceptance, a new frequency occasion may need a ring entry, so two are kept spare
  assign pf_ready = rst_n && !ctx_valid && (prep_seq_reg == accept_seq_reg) &&
      (in_flight < NREC) && (fo_in_flight < 3'd6);
  assign accept = pf_valid && pf_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_seq_reg <= {SEQ_W{1'b0}};
    end else if (accept) begin
      accept_seq_reg <= accept_seq_reg + 1'b1;
    end
  end

  // preparation, boundary sets taken in turn
  wire [SEQ_W-1:0] sets_held = prep_seq_reg - released_seq_reg;
  assign prep_start = (prep_seq_reg != accept_seq_reg) && !ctx_valid && prep_ready &&
      (sets_held <= 4'd2);
  assign prep_first = prep_fo_first ? 7'd0 : prep_stop ? prep_next : pre_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_seq_reg    <= {SEQ_W{1'b0}};
      prepped_seq_reg <= {SEQ_W{1'b0}};
      pre_ptr_reg     <= 7'd0;
      set_next_reg    <= 2'd0;
    end else begin
      if (prep_start) begin
        prep_seq_reg <= prep_seq_reg + 1'b1;
        set_next_reg <= (set_next_reg == 2'd2) ? 2'd0 : set_next_reg + 2'd1;
      end
      if (prep_stop) begin
        pre_ptr_reg <= prep_next;
      end
      if (prep_done) begin
        prepped_seq_reg <= prepped_seq_reg + 1'b1;
      end
    end
  end

  // pass over the profile
  wire [SEQ_W-1:0] passes_unreleased = pass_seq_reg - released_seq_reg;
  assign pass_start = (pass_seq_reg != prepped_seq_reg) && scan_ready && (passes_unreleased <= 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_seq_reg    <= {SEQ_W{1'b0}};
      scanned_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (pass_start) begin
        pass_seq_reg <= pass_seq_reg + 1'b1;
      end
      if (scan_done) begin
        scanned_seq_reg <= scanned_seq_reg + 1'b1;
      end
    end
  end

  // the beta level of a profile is known once its noise floor is done
  always @(posedge clk) begin
    if (!rst_n) begin
      noise_seq_reg <= {SEQ_W{1'b0}};
    end else if (noise_done) begin
      noise_seq_reg <= noise_seq_reg + 1'b1;
    end
  end

  // windows, profiles back to back
  wire [SEQ_W-1:0] windows_unmasked = window_seq_reg - masked_seq_reg;
  assign window_start = (window_seq_reg != scanned_seq_reg) && window_ready &&
      (windows_unmasked <= 4'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      window_seq_reg   <= {SEQ_W{1'b0}};
      released_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (window_start) begin
        window_seq_reg <= window_seq_reg + 1'b1;
      end
      if (window_release) begin
        released_seq_reg <= released_seq_reg + 1'b1;
      end
    end
  end

  // leakage mask
  wire [SEQ_W-1:0] masks_unreported = mask_seq_reg - resulted_seq_reg;
  assign mask_start = (mask_seq_reg != collected_seq_reg) && (mask_seq_reg != noise_seq_reg) &&
      mask_ready && (masks_unreported <= 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      collected_seq_reg <= {SEQ_W{1'b0}};
      mask_seq_reg      <= {SEQ_W{1'b0}};
      masked_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      if (collected) begin
        collected_seq_reg <= collected_seq_reg + 1'b1;
      end
      if (mask_start) begin
        mask_seq_reg <= mask_seq_reg + 1'b1;
      end
      if (mask_done) begin
        masked_seq_reg <= masked_seq_reg + 1'b1;
      end
    end
  end

  // results, into the store of the frequency occasion being sent or the next one
  wire [2:0] result_fo_distance = result_fo_seq - emit_seq;
  assign result_start = (result_seq_reg != masked_seq_reg) && result_ready &&
      (result_fo_distance <= 3'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      result_seq_reg   <= {SEQ_W{1'b0}};
      resulted_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (result_start) begin
        result_seq_reg <= result_seq_reg + 1'b1;
      end
      if (result_end) begin
        resulted_seq_reg <= resulted_seq_reg + 1'b1;
      end
    end
  end

  assign accept_index  = accept_seq_reg[2:0];
  assign prep_index    = prep_seq_reg[2:0];
  assign prep_set      = set_next_reg;
  assign walk_index    = prep_seq_reg[2:0] - 3'd1;
  assign pass_index    = pass_seq_reg[2:0];
  assign pass_parity   = pass_seq_reg[0];
  assign scan_index    = scanned_seq_reg[2:0];
  assign window_index  = window_seq_reg[2:0];
  assign window_parity = window_seq_reg[0];
  assign mask_index    = mask_seq_reg[2:0];
  assign mask_parity   = mask_seq_reg[0];
  assign result_index  = result_seq_reg[2:0];
  assign result_parity = result_seq_reg[0];
  assign output_index  = resulted_seq_reg[2:0];

endmodule
