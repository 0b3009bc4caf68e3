`include "ipr_defs.vh"

module ipr_adm_bound (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            clear,
    input  wire                            start,
    input  wire [         `IPR_TIME_W-1:0] last_time,
    input  wire [          `IPR_DEC_W-1:0] dec,
    input  wire [     `IPR_FFT_LOG2_W-1:0] fft_log2,
    input  wire [     `IPR_FFT_LOG2_W-1:0] ifft_log2,
    input  wire [     `IPR_FDM_LOG2_W-1:0] fdm_log2,
    input  wire [        `IPR_NROOT_W-1:0] nroot,
    input  wire [        `IPR_SMASK_W-1:0] smask,
    input  wire [        `IPR_LCODE_W-1:0] lcode,
    input  wire [            `IPR_K_W-1:0] cancel_count,
    input  wire                            long_class,
    input  wire [        `IPR_LIMIT_W-1:0] limit_short,
    input  wire [        `IPR_LIMIT_W-1:0] limit_long,
    input  wire [       `IPR_FABRIC_W-1:0] fabric_allow,
    input  wire [         `IPR_TIME_W-1:0] tm_count,
    input  wire [`IPR_TABLE_WINDOWS_W-1:0] last_windows,
    input  wire [`IPR_TABLE_WINDOWS_W-1:0] most_windows,
    input  wire                            windows_final,
    input  wire                            commit,
    input  wire                            reject,
    output reg                             header_done,
    output wire                            done,
    output reg  [        `IPR_CYCLE_W-1:0] bound,
    output reg                             over,
    output reg                             store_half,
    output reg                             store_double
);

  localparam STAGES = 16;
  localparam CW = `IPR_CYCLE_W;
  localparam DW = 24;
  localparam [CW-1:0] FE_SHORT = 34'd192;
  localparam [CW-1:0] FE_LONG = 34'd1152;
  localparam [DW-1:0] FFT_GAP = 24'd16;
  localparam [DW-1:0] FFT_LATENCY = 24'd72;
  localparam [DW-1:0] CORR_START = 24'd112;
  localparam [DW-1:0] CORR_LATENCY = 24'd72;
  localparam [DW-1:0] DET_GAP = 24'd4;
  localparam [DW-1:0] DET_START = 24'd32;
  localparam WW = 12;
  localparam [WW-1:0] DET_WINDOW_GAP = 12'd12;
  localparam [WW-1:0] DET_START_GAP = 12'd24;
  localparam [WW-1:0] DET_START_EXTRA = 12'd12;
  localparam LW = 10;
  localparam [LW-1:0] DET_BASE = 10'd104;
  localparam TAIL_STAGES = 13;
  localparam [DW-1:0] PEND_MAX = {DW{1'b1}};
  localparam [`IPR_FFT_LOG2_W-1:0] FFT_LOG2_MAX = 4'd13;
  localparam [DW-1:0] MERGE = 24'd16;
  // selection, canceller end and correlator start of the second search
  localparam [DW-1:0] CANCEL_FIXED = 24'd48 + 24'd64 + 24'd112;
  localparam [DW-1:0] CANCEL_GAP = 24'd40;
  localparam [11:0] HALF_WORDS = 12'd844;

  function [CW-1:0] later;
    input [CW-1:0] a;
    input [CW-1:0] b;
    reg [CW-1:0] diff;
    begin
      diff  = a - b;
      later = diff[CW-1] ? b : a;
    end
  endfunction

  // committed schedule
  reg [CW-1:0] fft_free_reg;
  reg [CW-1:0] fft_drain_reg;
  reg [`IPR_FFT_LOG2_W-1:0] fft_size_reg;
  reg [CW-1:0] corr_free_reg;
  reg [CW-1:0] det_free_reg;
  reg [CW-1:0] rec_free_reg;
  reg [DW-1:0] rec_pend_reg;
  reg [CW-1:0] rel_free_reg[0:1];
  reg next_half_reg;
  reg [CW-1:0] now_reg;

  // valid chain
  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {STAGES{1'b0}};
      header_done <= 1'b0;
    end else if (clear || commit || reject) begin
      valid_reg   <= {STAGES{1'b0}};
      header_done <= 1'b0;
    end else if (start) begin
      valid_reg   <= {{(STAGES - 1) {1'b0}}, 1'b1};
      header_done <= 1'b0;
    end else begin
      valid_reg   <= {valid_reg[STAGES-2:0], 1'b0};
      header_done <= header_done | valid_reg[STAGES-1];
    end
  end

  // the window counts enter at the detector excess stage, thirteen registers
  // ahead of over, so done waits until the counts have been final that long
  reg [TAIL_STAGES-1:0] settle_reg;

  always @(posedge clk) begin
    if (!rst_n || commit || reject) begin
      settle_reg <= {TAIL_STAGES{1'b0}};
    end else begin
      settle_reg <= {settle_reg[TAIL_STAGES-2:0], windows_final};
    end
  end

  assign done = header_done && settle_reg[TAIL_STAGES-1];

  // stage 1: origin and job times
  reg [CW-1:0] origin_reg;
  reg [CW-1:0] ring_reg;
  reg [CW-1:0] fft_ready_reg;
  reg [DW-1:0] fft_job_reg;
  reg [DW-1:0] fft_lat_reg;
  reg [DW-1:0] corr_lead_reg;
  reg [DW-1:0] stream_work_reg;
  reg [DW-1:0] det_gaps_reg;
  reg [DW-1:0] det_tail_reg;
  reg [DW-1:0] rec_work_reg;
  reg [3:0] streams_reg;
  reg [DW-1:0] quarter_n_reg;
  reg [8:0] store_words_reg;
  reg [8:0] pass_words_reg;
  reg [6:0] rg_first_reg;
  reg [`IPR_K_W-1:0] cancel_slots_reg;
  reg cancel_reg;

  wire [DW-1:0] quarter_n = {{(DW - 1) {1'b0}}, 1'b1} << (fft_log2 - 4'd2);
  wire [DW-1:0] three_quarter_m = {{(DW - 2) {1'b0}}, 2'b11} << (ifft_log2 - 4'd2);
  wire [DW-1:0] root_count = {{(DW - 7) {1'b0}}, nroot};
  wire [DW-1:0] fo_count = {{(DW - 1) {1'b0}}, 1'b1} << fdm_log2;
  wire [3:0] stream_count = {3'd0, smask[0]} + {3'd0, smask[1]} + {3'd0, smask[2]} +
      {3'd0, smask[3]} + {3'd0, smask[4]} + {3'd0, smask[5]} + {3'd0, smask[6]} + {3'd0, smask[7]};

  // store words of one frequency occasion and stream, ceil(L/4) + 1, the
  // longer of them and the root generator time, max(ceil(L/4), 20 + 5 n_L),
  // and the time to a root's first beat, 24 + 5 n_L
  reg [8:0] store_words;
  reg [8:0] pass_words;
  reg [6:0] rg_first;

  always @(*) begin
    case (lcode)
      `IPR_L_139: begin
        store_words = 9'd36;
        pass_words  = 9'd60;
        rg_first    = 7'd64;
      end
      `IPR_L_571: begin
        store_words = 9'd144;
        pass_words  = 9'd144;
        rg_first    = 7'd74;
      end
      `IPR_L_839: begin
        store_words = 9'd211;
        pass_words  = 9'd211;
        rg_first    = 7'd74;
      end
      default: begin
        store_words = 9'd289;
        pass_words  = 9'd289;
        rg_first    = 7'd79;
      end
    endcase
  end

  wire [11:0] occasion_words = {3'd0, store_words} << fdm_log2;
  wire two_halves = occasion_words > HALF_WORDS;

  always @(posedge clk) begin
    origin_reg <= {last_time, 2'b00};
    ring_reg <= {last_time, 2'b00} + ((dec == `IPR_DEC_1 || dec == `IPR_DEC_2) ? FE_SHORT : FE_LONG);
    // the core takes a job of another size only after the previous job has
    // left it, so a size change waits for the drain instead of fft_free
    fft_ready_reg <= (fft_log2 == fft_size_reg) ? fft_free_reg : fft_drain_reg;
    fft_job_reg <= quarter_n + FFT_GAP;
    fft_lat_reg <= quarter_n + FFT_LATENCY;
    corr_lead_reg <= quarter_n + FFT_LATENCY + CORR_START;
    stream_work_reg <= root_count << (ifft_log2 - 4'd2 + {2'd0, fdm_log2});
    det_gaps_reg <= root_count << (4'd2 + {2'd0, fdm_log2});
    det_tail_reg <= three_quarter_m + (CORR_LATENCY + DET_START - DET_GAP);
    rec_work_reg <= (fo_count << 5) + (fo_count << 4);
    streams_reg <= stream_count;
    quarter_n_reg <= quarter_n;
    store_words_reg <= store_words;
    pass_words_reg <= pass_words;
    rg_first_reg <= rg_first;
    cancel_slots_reg <= cancel_count;
    cancel_reg <= cancel_count != {`IPR_K_W{1'b0}};
    store_double <= two_halves;
    store_half <= !two_halves && next_half_reg;
  end

  // detector excess
  // a root with more than M/4 - 12 windows holds every pass for one clock a
  // window, so the excess X over M/4 + 4 is added to every pass after the
  // first, and the excess Y of T_DS, which starts at M/4 - 24 windows and
  // runs at most 12 ahead of X, to the first, which gives (P - 1)*X + Y
  reg [WW-1:0] excess_reg;
  reg [WW-1:0] start_extra_reg;
  reg [WW-1:0] start_extra_q_reg;
  reg [`IPR_TABLE_WINDOWS_W-1:0] tail_windows_reg;
  reg [WW+6:0] root_excess_reg;
  reg [DW-1:0] pass_excess_reg;

  wire [WW-1:0] quarter_m = {{(WW - 1) {1'b0}}, 1'b1} << (ifft_log2 - 4'd2);
  wire [WW-1:0] window_need = {{(WW - 9) {1'b0}}, most_windows} + DET_WINDOW_GAP;
  wire [WW-1:0] start_need = {{(WW - 9) {1'b0}}, most_windows} + DET_START_GAP;
  wire slow_windows = window_need > quarter_m;
  wire slow_start = start_need > quarter_m;
  wire [WW-1:0] start_over = start_need - quarter_m;

  always @(posedge clk) begin
    excess_reg <= slow_windows ? window_need - quarter_m : {WW{1'b0}};
    start_extra_reg <= !slow_start ? {WW{1'b0}} : slow_windows ? DET_START_EXTRA : start_over;
    tail_windows_reg <= slow_windows ? most_windows : last_windows;
    root_excess_reg <= excess_reg * nroot;
    start_extra_q_reg <= start_extra_reg;
    pass_excess_reg <= ({{(DW - WW - 7) {1'b0}}, root_excess_reg} << fdm_log2) +
        {{(DW - WW) {1'b0}}, start_extra_q_reg};
  end

  // stage 2: transform start and stream products
  reg [CW-1:0] fft_start_reg;
  reg [DW-1:0] corr_all_reg;
  reg [DW-1:0] fft_all_reg;
  reg [DW-1:0] step_reg;
  reg [DW-1:0] first_spectrum_reg;
  reg [DW-1:0] det_work_reg;
  reg [DW-1:0] corr_tail_reg;

  always @(posedge clk) begin
    fft_start_reg <= later(ring_reg, fft_ready_reg);
    corr_all_reg <= stream_work_reg * {20'd0, streams_reg};
    fft_all_reg <= fft_job_reg * {20'd0, streams_reg};
    step_reg <= (stream_work_reg > fft_job_reg) ? stream_work_reg : fft_job_reg;
    first_spectrum_reg <= corr_lead_reg + fft_job_reg + stream_work_reg;
    det_work_reg <= stream_work_reg + det_gaps_reg;
    corr_tail_reg <= det_tail_reg + det_gaps_reg;
  end

  // cancellation phase
  // T_X = T_RG + F (G' + (S - 1) W + T_XG) + F K (G' + (max(S, 2) - 1) W + T_XG)
  // + W + T_XE with W the store words, then selection, correlator start and
  // the second search's work
  reg [12:0] stream_words_reg;
  reg [12:0] write_words_reg;
  reg [12:0] pass_all_reg;
  reg [12:0] pass_write_reg;
  reg [16:0] cancel_passes_reg;
  reg [DW-1:0] cancel_work_reg;
  reg [DW-1:0] second_corr_reg;
  reg [8:0] cancel_tail_reg;
  reg [8:0] cancel_tail_q_reg;
  reg [8:0] cancel_tail_q2_reg;

  wire [3:0] other_streams = streams_reg - 4'd1;
  wire [3:0] write_streams = (streams_reg > 4'd2) ? other_streams : 4'd1;

  always @(posedge clk) begin
    stream_words_reg <= {4'd0, store_words_reg} * {9'd0, other_streams};
    write_words_reg <= {4'd0, store_words_reg} * {9'd0, write_streams};
    cancel_tail_reg <= store_words_reg + {2'd0, rg_first_reg};
    pass_all_reg <= stream_words_reg + {4'd0, pass_words_reg} + CANCEL_GAP[12:0];
    pass_write_reg <= write_words_reg + {4'd0, pass_words_reg} + CANCEL_GAP[12:0];
    cancel_tail_q_reg <= cancel_tail_reg;
    cancel_passes_reg <= {4'd0, pass_all_reg} + {4'd0, pass_write_reg} * {14'd0, cancel_slots_reg};
    cancel_tail_q2_reg <= cancel_tail_q_reg;
    cancel_work_reg <= ({{(DW - 17) {1'b0}}, cancel_passes_reg} << fdm_log2) + CANCEL_FIXED +
        {{(DW - 9) {1'b0}}, cancel_tail_q2_reg};
    second_corr_reg <= cancel_work_reg + corr_all_reg;
  end

  // store halves
  // the first spectrum word of an occasion can be written N/4 clocks after E
  reg [CW-1:0] first_write_reg;
  reg half_late_reg;

  wire [CW-1:0] wait_half0 = first_write_reg - rel_free_reg[0];
  wire [CW-1:0] wait_half1 = first_write_reg - rel_free_reg[1];

  always @(posedge clk) begin
    first_write_reg <= origin_reg + {{(CW - DW) {1'b0}}, quarter_n_reg};
    half_late_reg <= store_double ? (wait_half0[CW-1] || wait_half1[CW-1]) :
        (store_half ? wait_half1[CW-1] : wait_half0[CW-1]);
  end

  // stage 3
  reg [DW-1:0] det_all_reg;
  reg [DW-1:0] det_tail_all_reg;
  reg [CW-1:0] chain_base_reg;
  reg [CW-1:0] corr_busy_reg;
  reg [DW-1:0] chain_steps_reg;
  reg [CW-1:0] fft_next_reg;

  always @(posedge clk) begin
    det_all_reg <= det_work_reg + pass_excess_reg;
    det_tail_all_reg <= corr_tail_reg + pass_excess_reg;
    chain_base_reg <= fft_start_reg + {{(CW - DW) {1'b0}}, first_spectrum_reg};
    corr_busy_reg <= corr_free_reg + {{(CW - DW) {1'b0}}, corr_all_reg};
    chain_steps_reg <= step_reg * {20'd0, streams_reg - 4'd1};
    fft_next_reg <= fft_start_reg + {{(CW - DW) {1'b0}}, fft_all_reg};
  end

  // stage 4 and 5: correlator end
  reg [CW-1:0] chain_end_reg;
  reg [CW-1:0] corr_end_reg;
  reg [CW-1:0] fft_drained_reg;

  always @(posedge clk) begin
    chain_end_reg <= chain_base_reg + {{(CW - DW) {1'b0}}, chain_steps_reg};
    corr_end_reg <= later(corr_busy_reg, chain_end_reg);
    fft_drained_reg <= fft_next_reg + {{(CW - DW) {1'b0}}, fft_lat_reg};
  end

  // stage 6 and 7: detector pass end and latency
  reg [CW-1:0] profile_end_reg;
  reg [CW-1:0] det_busy_reg;
  reg [CW-1:0] scan_end_reg;
  reg [LW-1:0] det_latency_reg;

  always @(posedge clk) begin
    profile_end_reg <= corr_end_reg + {{(CW - DW) {1'b0}}, det_tail_all_reg};
    det_busy_reg <= det_free_reg + {{(CW - DW) {1'b0}}, det_all_reg};
    scan_end_reg <= later(profile_end_reg, det_busy_reg);
    det_latency_reg <= DET_BASE + {tail_windows_reg, 1'b0} + {1'b0, tail_windows_reg};
  end

  // the pending writer time is only 24 bits wide, so the upper bits of the
  // record end take just its carry, selected one stage later to keep the
  // full 34-bit carry chain out of a single stage
  reg [DW:0] rec_after_low_reg;
  reg [CW-DW-1:0] rec_free_high_reg;
  reg [CW-DW-1:0] rec_free_up_reg;

  always @(posedge clk) begin
    rec_after_low_reg <= {1'b0, rec_free_reg[DW-1:0]} + {1'b0, rec_pend_reg};
    rec_free_high_reg <= rec_free_reg[CW-1:DW];
    rec_free_up_reg   <= rec_free_reg[CW-1:DW] + {{(CW - DW - 1) {1'b0}}, 1'b1};
  end

  // second search
  // With K above zero the detector end moves on by T_SEL + T_X, the second
  // correlator pass, its detector tail, another T_DL and the merge. The offsets
  // are formed in step with scan_end_reg so that the counts still pass
  // thirteen registers up to over.
  reg [DW-1:0] det_latency_q_reg;
  reg [DW-1:0] det_twice_reg;
  reg [DW-1:0] second_tail_reg;
  reg [DW-1:0] second_scan_reg;
  reg [DW-1:0] det_offset_reg;
  reg [DW-1:0] second_corr_offset_reg;
  reg [DW-1:0] second_scan_offset_reg;
  reg [CW-1:0] second_corr_end_reg;
  reg [CW-1:0] second_scan_end_reg;

  always @(posedge clk) begin
    det_latency_q_reg <= {{(DW - LW) {1'b0}}, det_latency_reg};
    det_twice_reg <= {{(DW - LW - 1) {1'b0}}, det_latency_reg, 1'b0} + MERGE;
    second_scan_reg <= det_tail_all_reg + det_latency_q_reg;
    second_tail_reg <= det_tail_all_reg + det_twice_reg;
    det_offset_reg <= cancel_reg ? second_tail_reg + second_corr_reg :
        {{(DW - LW) {1'b0}}, det_latency_reg};
    second_corr_offset_reg <= {{(DW - LW) {1'b0}}, det_latency_reg} + second_corr_reg;
    second_scan_offset_reg <= second_scan_reg + second_corr_reg;
    second_corr_end_reg <= scan_end_reg + {{(CW - DW) {1'b0}}, second_corr_offset_reg};
    second_scan_end_reg <= scan_end_reg + {{(CW - DW) {1'b0}}, second_scan_offset_reg};
  end

  // stage 8 to 11: records
  reg [CW-1:0] det_end_reg;
  reg [CW-1:0] rec_after_reg;
  reg [CW-1:0] rec_after_origin_reg;
  reg [CW-1:0] rec_start_a_reg;
  reg [CW-1:0] rec_start_reg;
  reg [CW-1:0] rec_end_reg;

  always @(posedge clk) begin
    det_end_reg <= scan_end_reg + {{(CW - DW) {1'b0}}, det_offset_reg};
    rec_after_reg[DW-1:0] <= rec_after_low_reg[DW-1:0];
    rec_after_reg[CW-1:DW] <= rec_after_low_reg[DW] ? rec_free_up_reg : rec_free_high_reg;
    rec_after_origin_reg <= origin_reg + {{(CW - DW) {1'b0}}, rec_pend_reg};
    rec_start_a_reg <= later(det_end_reg, rec_after_reg);
    rec_start_reg <= later(rec_start_a_reg, rec_after_origin_reg);
    rec_end_reg <= rec_start_reg + {{(CW - DW) {1'b0}}, rec_work_reg};
  end

  // stage 12 to 14: bound and limit
  reg [CW-1:0] span_reg;

  always @(posedge clk) begin
    span_reg <= rec_end_reg - origin_reg;
    bound <= span_reg + {{(CW - 16) {1'b0}}, fabric_allow};
    over <= bound > {{(CW - 20) {1'b0}}, (long_class ? limit_long : limit_short)} || half_late_reg;
  end

  // schedule update
  // entries left behind the count are pulled up to it every cycle, which
  // keeps the modulo comparisons valid and cannot change a later bound
  // because every term they are compared with lies after the count
  wire [DW-1:0] pend_sum = rec_pend_reg + rec_work_reg;
  wire [CW-1:0] corr_done = cancel_reg ? second_corr_end_reg : corr_end_reg;

  always @(posedge clk) begin
    now_reg <= {tm_count, 2'b00};
    if (!rst_n) begin
      fft_free_reg  <= {CW{1'b0}};
      fft_drain_reg <= {CW{1'b0}};
      fft_size_reg  <= FFT_LOG2_MAX;
      corr_free_reg <= {CW{1'b0}};
      det_free_reg  <= {CW{1'b0}};
      rec_free_reg  <= {CW{1'b0}};
      rec_pend_reg  <= {DW{1'b0}};
    end else if (commit) begin
      fft_free_reg  <= fft_next_reg;
      fft_drain_reg <= fft_drained_reg;
      fft_size_reg  <= fft_log2;
      corr_free_reg <= corr_done;
      det_free_reg  <= cancel_reg ? second_scan_end_reg : scan_end_reg;
      rec_free_reg  <= rec_end_reg;
      rec_pend_reg  <= {DW{1'b0}};
    end else begin
      fft_free_reg  <= later(fft_free_reg, now_reg);
      fft_drain_reg <= later(fft_drain_reg, now_reg);
      corr_free_reg <= later(corr_free_reg, now_reg);
      det_free_reg  <= later(det_free_reg, now_reg);
      rec_free_reg  <= later(rec_free_reg, now_reg);
      if (reject) rec_pend_reg <= (pend_sum < rec_pend_reg) ? PEND_MAX : pend_sum;
    end
  end

  // store half release times, held at the count like the schedule
  wire take_half0 = store_double || !store_half;
  wire take_half1 = store_double || store_half;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_free_reg[0] <= {CW{1'b0}};
      rel_free_reg[1] <= {CW{1'b0}};
      next_half_reg   <= 1'b0;
    end else begin
      rel_free_reg[0] <= (commit && take_half0) ? corr_done : later(rel_free_reg[0], now_reg);
      rel_free_reg[1] <= (commit && take_half1) ? corr_done : later(rel_free_reg[1], now_reg);
      if (commit) next_half_reg <= !store_double && !store_half;
    end
  end

endmodule
