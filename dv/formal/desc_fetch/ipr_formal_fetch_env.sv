`include "ipr_defs.vh"

module ipr_formal_fetch_env #(
    parameter bit FREE_CFG = 1'b0,
    parameter int SPEC     = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_axi_arready,
    input logic [`IPR_AXI_DW-1:0] m_axi_rdata,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rvalid,
    input logic                   cfg_enable,
    input logic [`IPR_AXI_AW-1:0] cfg_base,
    input logic [            3:0] cfg_size_log2,
    input logic [           15:0] cfg_prod,
    input logic                   cfg_qreset,
    input logic                   soft_stop,
    input logic                   desc_ready,
    input logic [`IPR_AXI_AW-1:0] base_seed,
    input logic [            3:0] size_seed,
    input logic [           15:0] pick_index_seed,
    input logic [            5:0] pick_beat_seed,
    input logic [`IPR_AXI_DW-1:0] pick_data_seed
);

  localparam int AW = `IPR_AXI_AW;
  localparam int DW = `IPR_AXI_DW;
  localparam int BEATS = `IPR_DESC_BEATS;
  localparam int RAM_DEPTH = 128;
  localparam logic [5:0] LAST_BEAT = 6'(BEATS - 1);

  logic [`IPR_AXI_IDW-1:0] m_axi_arid;
  logic [          AW-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic                    m_axi_arlock;
  logic [             3:0] m_axi_arcache;
  logic [             2:0] m_axi_arprot;
  logic [             3:0] m_axi_arqos;
  logic                    m_axi_arvalid;
  logic                    m_axi_rlast;
  logic                    m_axi_rready;
  logic [            15:0] st_cons;
  logic                    st_halt;
  logic                    ev_desc_err;
  logic                    axi_idle;
  logic                    fetch_idle;
  logic                    desc_valid;
  logic [          DW-1:0] desc_data;
  logic                    desc_last;
  logic [            15:0] desc_index;

  ipr_desc_fetch dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    ({`IPR_AXI_IDW{1'b0}}),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .cfg_enable   (cfg_enable),
      .cfg_base     (cfg_base),
      .cfg_size_log2(cfg_size_log2),
      .cfg_prod     (cfg_prod),
      .cfg_qreset   (cfg_qreset),
      .soft_stop    (soft_stop),
      .st_cons      (st_cons),
      .st_halt      (st_halt),
      .ev_desc_err  (ev_desc_err),
      .axi_idle     (axi_idle),
      .fetch_idle   (fetch_idle),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc_data    (desc_data),
      .desc_last    (desc_last),
      .desc_index   (desc_index)
  );

  // reset first, then at any time
  logic started = 1'b0;
  logic live_reg = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    live_reg <= rst_n && started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // SPEC 1 and 2 select one reading of the interface that the unit breaks,
  // and 3 the cover points, each checked without the other assertions
  wire check = live_reg && rst_n && (SPEC == 0);
  wire check_spec = live_reg && rst_n;

  // free values taken in the first cycle and held
  logic [AW-1:0] base_hold;
  logic [3:0] size_hold;
  logic [15:0] pick_index;
  logic [5:0] pick_beat;
  logic [DW-1:0] pick_data;

  always @(posedge clk) begin
    if (!started) begin
      base_hold  <= base_seed;
      size_hold  <= size_seed;
      pick_index <= pick_index_seed;
      pick_beat  <= pick_beat_seed;
      pick_data  <= pick_data_seed;
    end
  end

  // ring settings
  wire [16:0] ring_size = 17'd1 << cfg_size_log2;
  wire [15:0] ring_mask = 16'(ring_size - 17'd1);

  always @(*) begin
    assume (cfg_base[9:0] == 10'd0);
    assume (cfg_size_log2 <= 4'd12);
    if (!FREE_CFG && started) begin
      assume (cfg_base == base_hold);
      assume (cfg_size_log2 == size_hold);
    end
    if (started) assume (pick_beat <= LAST_BEAT);
  end

  // request side: the request on the bus and the index it should carry
  logic ar_pending_reg;
  logic [15:0] ar_index_reg;
  logic ar_live_reg;
  logic [AW-1:0] araddr_prev;
  logic [7:0] arlen_prev;
  logic [2:0] arsize_prev;
  logic [1:0] arburst_prev;
  logic [15:0] issue_ref_reg;
  logic enable_prev;
  logic soft_stop_prev;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire new_request = m_axi_arvalid && !ar_pending_reg;
  wire [15:0] request_index = new_request ? issue_ref_reg : ar_index_reg;

  // read slave: accepted bursts in order, oldest at the head
  logic [15:0] burst_index_reg[4];
  logic burst_live_reg[4];
  logic [1:0] burst_head_reg;
  logic [2:0] burst_count_reg;
  logic [5:0] r_beat_reg;
  logic r_hold_reg;
  logic [DW-1:0] rdata_prev;
  logic [1:0] rresp_prev;

  wire [15:0] head_index = burst_index_reg[burst_head_reg];
  wire head_live = burst_live_reg[burst_head_reg];
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire beat_live = r_take && head_live && !cfg_qreset;
  wire beat_error = beat_live && (m_axi_rresp != 2'b00);
  wire beat_keep = beat_live && (m_axi_rresp == 2'b00);
  wire desc_done = beat_keep && m_axi_rlast;
  wire burst_end = r_take && m_axi_rlast;
  wire kill = cfg_qreset || beat_error;

  assign m_axi_rlast = (r_beat_reg == LAST_BEAT);

  always @(*) begin
    if (started && rst_n) begin
      if (m_axi_rvalid) assume (burst_count_reg != 3'd0);
      if (r_hold_reg) begin
        assume (m_axi_rvalid);
        assume (m_axi_rdata == rdata_prev);
        assume (m_axi_rresp == rresp_prev);
      end
      if (m_axi_rvalid && head_index == pick_index && r_beat_reg == pick_beat) begin
        assume (m_axi_rdata == pick_data);
      end
    end
  end

  // reference of the consumer index, halt and error event
  logic [15:0] cons_ref_reg;
  logic halt_ref_reg;
  logic error_prev;

  // descriptors received and not yet started at the output, oldest first,
  // with a mark on those a queue reset has flushed
  logic [15:0] held_index_reg[4];
  logic held_flushed_reg[4];
  logic [1:0] held_head_reg;
  logic [2:0] held_count_reg;

  // output side
  logic [5:0] out_beat_reg;
  logic [15:0] out_index_reg;
  logic out_hold_reg;
  logic [DW-1:0] desc_data_prev;
  logic desc_last_prev;
  logic [15:0] desc_index_prev;

  wire pop = desc_valid && desc_ready;
  wire start = pop && (out_beat_reg == 6'd0);

  // software advances the producer index and keeps the ring from overfilling
  logic [15:0] prod_prev;
  logic prod_known_reg;

  // the producer index stays within 2^14 of the oldest descriptor held, so
  // that no index is held twice
  wire [15:0] oldest_index = (out_beat_reg != 6'd0) ? out_index_reg : held_index_reg[held_head_reg];
  wire oldest_valid = (out_beat_reg != 6'd0) || (held_count_reg != 3'd0);

  always @(*) begin
    if (started && rst_n) begin
      if (oldest_valid) assume (16'(cfg_prod - oldest_index) < 16'h4000);
      assume (16'(cfg_prod - cons_ref_reg) <= ring_size);
      if (prod_known_reg) begin
        assume (16'(cfg_prod - cons_ref_reg) >= 16'(prod_prev - cons_ref_reg));
      end
    end
  end

  // the held entry that a starting descriptor takes: the first one that
  // matches, with every entry ahead of it flushed
  logic [2:0] take_pos;
  logic take_found;
  logic take_flushed;

  always @(*) begin
    logic clear;
    take_pos = 3'd0;
    take_found = 1'b0;
    take_flushed = 1'b0;
    clear = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (!take_found && clear && 3'(k) < held_count_reg &&
          held_index_reg[2'(held_head_reg + k)] == desc_index) begin
        take_found = 1'b1;
        take_pos = 3'(k);
        take_flushed = held_flushed_reg[2'(held_head_reg+k)];
      end
      if (3'(k) < held_count_reg && !held_flushed_reg[2'(held_head_reg+k)]) clear = 1'b0;
    end
  end

  wire taken = start && take_found;
  wire [1:0] held_head_after = taken ? 2'(held_head_reg + take_pos + 3'd1) : held_head_reg;
  wire [2:0] held_count_after = held_count_reg - (taken ? take_pos + 3'd1 : 3'd0);
  wire keep_held = (held_count_after != 3'd0) && (dut.rd_beat_reg != 6'd0) &&
      (held_index_reg[held_head_after] == dut.rd_index_reg);

  // the followed word, once written into the ram at the followed address
  logic track_written_reg;
  logic [7:0] track_ptr_reg;
  wire track_beat = beat_keep && head_index == pick_index && r_beat_reg == pick_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_pending_reg <= 1'b0;
      ar_live_reg <= 1'b0;
      issue_ref_reg <= 16'd0;
      burst_head_reg <= 2'd0;
      burst_count_reg <= 3'd0;
      r_beat_reg <= 6'd0;
      r_hold_reg <= 1'b0;
      cons_ref_reg <= 16'd0;
      halt_ref_reg <= 1'b0;
      error_prev <= 1'b0;
      prod_known_reg <= 1'b0;
      held_head_reg <= 2'd0;
      held_count_reg <= 3'd0;
      out_beat_reg <= 6'd0;
      out_hold_reg <= 1'b0;
      track_written_reg <= 1'b0;
      enable_prev <= 1'b0;
      soft_stop_prev <= 1'b1;
    end else begin
      enable_prev <= cfg_enable;
      soft_stop_prev <= soft_stop;
      prod_known_reg <= !cfg_qreset;
      error_prev <= beat_error;

      // request
      ar_pending_reg <= m_axi_arvalid && !m_axi_arready;
      if (new_request) issue_ref_reg <= issue_ref_reg + 16'd1;
      ar_index_reg <= request_index;
      ar_live_reg  <= (new_request ? !halt_ref_reg : ar_live_reg) && !kill;

      // slave
      if (ar_take) begin
        burst_index_reg[2'(burst_head_reg+burst_count_reg)] <= request_index;
        burst_live_reg[2'(burst_head_reg+burst_count_reg)] <=
            (new_request ? !halt_ref_reg : ar_live_reg) && !kill;
      end
      if (kill) begin
        for (int k = 0; k < 4; k++) begin
          if (!(ar_take && 2'(k) == 2'(burst_head_reg + burst_count_reg))) begin
            burst_live_reg[k] <= 1'b0;
          end
        end
      end
      if (r_take) r_beat_reg <= m_axi_rlast ? 6'd0 : r_beat_reg + 6'd1;
      if (burst_end) burst_head_reg <= burst_head_reg + 2'd1;
      burst_count_reg <= burst_count_reg + 3'(ar_take) - 3'(burst_end);
      r_hold_reg <= m_axi_rvalid && !m_axi_rready;

      // reference
      if (desc_done) cons_ref_reg <= cons_ref_reg + 16'd1;
      if (beat_error) halt_ref_reg <= 1'b1;
      if (cfg_qreset) begin
        cons_ref_reg  <= cfg_prod;
        issue_ref_reg <= cfg_prod;
        halt_ref_reg  <= 1'b0;
      end

      // held descriptors, all of which a queue reset flushes; the flush task
      // keeps the one being read out of the ram, marked, to check it is never
      // started
      held_head_reg <= held_head_after;
      if (cfg_qreset && SPEC == 2) begin
        held_count_reg <= {2'd0, keep_held};
        held_flushed_reg[held_head_after] <= 1'b1;
      end else if (cfg_qreset) begin
        held_count_reg <= 3'd0;
      end else begin
        held_count_reg <= held_count_after + 3'(desc_done);
        if (desc_done) begin
          held_index_reg[2'(held_head_after+held_count_after)]   <= head_index;
          held_flushed_reg[2'(held_head_after+held_count_after)] <= 1'b0;
        end
      end

      // output
      if (pop) out_beat_reg <= desc_last ? 6'd0 : out_beat_reg + 6'd1;
      if (start) out_index_reg <= desc_index;
      out_hold_reg <= desc_valid && !desc_ready && !cfg_qreset;

      if (track_beat) begin
        track_written_reg <= (dut.u_ram.wr_addr == dut.u_ram.track_addr);
        track_ptr_reg <= dut.wr_ptr_reg;
      end
    end
    prod_prev <= cfg_prod;
    araddr_prev <= m_axi_araddr;
    arlen_prev <= m_axi_arlen;
    arsize_prev <= m_axi_arsize;
    arburst_prev <= m_axi_arburst;
    rdata_prev <= m_axi_rdata;
    rresp_prev <= m_axi_rresp;
    desc_data_prev <= desc_data;
    desc_last_prev <= desc_last;
    desc_index_prev <= desc_index;
  end

  wire  [5:0] remaining = (burst_count_reg != 3'd0 && head_live) ? 6'(BEATS) - r_beat_reg : 6'd0;
  logic [8:0] live_beats;

  always @(*) begin
    live_beats = 9'(remaining);
    for (int k = 1; k < 4; k++) begin
      if (3'(k) < burst_count_reg && burst_live_reg[2'(burst_head_reg+k)]) begin
        live_beats = live_beats + 9'(BEATS);
      end
    end
    if (m_axi_arvalid && (new_request ? !halt_ref_reg : ar_live_reg)) begin
      live_beats = live_beats + 9'(BEATS);
    end
  end

  wire [ 7:0] ram_held = 8'(dut.wr_ptr_reg - dut.rd_ptr_reg);
  wire [12:0] burst_bytes = 13'((m_axi_arlen + 9'd1) << m_axi_arsize);

  // read requests
  always @(posedge clk) begin
    if (check) begin
      df_ar_format :
      assert (!m_axi_arvalid || (m_axi_arlen == 8'(BEATS - 1) && m_axi_arsize == 3'd4 &&
                                 m_axi_arburst == 2'b01 && m_axi_araddr[9:0] == 10'd0));
      df_ar_4k : assert (!m_axi_arvalid || {1'b0, m_axi_araddr[11:0]} + burst_bytes <= 13'h1000);
      df_ar_stable :
      assert (!ar_pending_reg || (m_axi_arvalid && m_axi_araddr == araddr_prev &&
                                  m_axi_arlen == arlen_prev && m_axi_arsize == arsize_prev &&
                                  m_axi_arburst == arburst_prev));
      df_ar_due :
      assert (!new_request || (enable_prev && !soft_stop_prev &&
                               16'(issue_ref_reg - cons_ref_reg) < 16'(cfg_prod - cons_ref_reg)));
      df_two_bursts : assert (burst_count_reg + 3'(m_axi_arvalid) <= 3'd2);
      df_room : assert (live_beats + 9'(ram_held) <= 9'(RAM_DEPTH));
      if (!FREE_CFG) begin
        df_ar_addr :
        assert (!new_request ||
                m_axi_araddr == cfg_base + {14'd0, issue_ref_reg & ring_mask, 10'd0});
      end
    end
  end

  // consumer index, halt and error
  always @(posedge clk) begin
    if (check) begin
      df_cons : assert (st_cons == cons_ref_reg);
      df_cons_prod :
      assert (!desc_done || (16'(cfg_prod - head_index) != 16'd0 &&
                             17'(16'(cfg_prod - head_index)) <= ring_size));
      df_halt : assert (st_halt == halt_ref_reg);
      df_error_event : assert (ev_desc_err == error_prev);
      df_error_cons : assert (!beat_error || st_cons == head_index);
    end
  end

  // descriptors at the output
  always @(posedge clk) begin
    if (check) begin
      df_out_hold :
      assert (!out_hold_reg || (desc_valid && desc_data == desc_data_prev &&
                                desc_last == desc_last_prev && desc_index == desc_index_prev));
      df_out_order : assert (!start || take_found);
      df_out_whole :
      assert (!pop || (desc_last == (out_beat_reg == LAST_BEAT) &&
                       (out_beat_reg == 6'd0 || desc_index == out_index_reg)));
      df_out_data :
      assert (!(pop && desc_index == pick_index && out_beat_reg == pick_beat && track_written_reg) ||
              desc_data == pick_data);
    end
  end

  // interface readings the unit breaks
  always @(posedge clk) begin
    if (check_spec) begin
      if (SPEC == 1) begin
        df_halt_no_request : assert (!new_request || !halt_ref_reg);
      end
      if (SPEC == 2) begin
        df_qreset_flush : assert (!start || !take_flushed);
      end
    end
  end

  // reachability of the checks
  always @(posedge clk) begin
    if (check_spec && SPEC == 3) begin
      cv_two_bursts : cover (burst_count_reg == 3'd2);
      cv_error : cover (beat_error && burst_count_reg == 3'd2);
      cv_track :
      cover (pop && desc_index == pick_index && out_beat_reg == pick_beat && track_written_reg);
      cv_flush_moving : cover (cfg_qreset && held_count_reg != 3'd0 && dut.rd_beat_reg != 6'd0 && !desc_valid);
      cv_flush_offered : cover (cfg_qreset && desc_valid && !desc_ready && out_beat_reg == 6'd0);
    end
  end

  // induction helpers: outstanding bursts against the unit's burst slots
  wire request_live = new_request ? !halt_ref_reg : ar_live_reg;
  logic [2:0] live_count;

  always @(*) begin
    live_count = 3'(m_axi_arvalid && request_live);
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < burst_count_reg && burst_live_reg[2'(burst_head_reg+k)]) begin
        live_count = live_count + 3'd1;
      end
    end
  end

  logic slot_live[2];
  logic [15:0] slot_index[2];

  always @(*) begin
    for (int k = 0; k < 2; k++) begin
      if (3'(k) < burst_count_reg) begin
        slot_live[k]  = burst_live_reg[2'(burst_head_reg+k)];
        slot_index[k] = burst_index_reg[2'(burst_head_reg+k)];
      end else begin
        slot_live[k]  = request_live;
        slot_index[k] = request_index;
      end
    end
  end

  // live bursts follow the dead ones and carry consecutive indices from the
  // consumer index
  logic live_then_dead;
  logic live_index_bad;

  always @(*) begin
    logic seen;
    logic [15:0] next;
    seen = 1'b0;
    next = cons_ref_reg;
    live_then_dead = 1'b0;
    live_index_bad = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (3'(k) < burst_count_reg) begin
        if (seen && !burst_live_reg[2'(burst_head_reg+k)]) live_then_dead = 1'b1;
        if (burst_live_reg[2'(burst_head_reg+k)]) begin
          seen = 1'b1;
          if (burst_index_reg[2'(burst_head_reg+k)] != next) live_index_bad = 1'b1;
          next = next + 16'd1;
        end
      end
    end
    if (m_axi_arvalid) begin
      if (seen && !request_live) live_then_dead = 1'b1;
      if (request_live && request_index != next) live_index_bad = 1'b1;
    end
  end

  wire [7:0] dut_alloc = dut.alloc_ptr_reg;
  wire [7:0] dut_wr = dut.wr_ptr_reg;
  wire [7:0] dut_commit = dut.commit_ptr_reg;
  wire [7:0] dut_rd = dut.rd_ptr_reg;

  always @(posedge clk) begin
    if (check) begin
      hf_burst_count : assert ({1'b0, dut.burst_count_reg} == burst_count_reg + 3'(m_axi_arvalid));
      hf_arvalid : assert (m_axi_arvalid == dut.arvalid_reg);
      hf_slot_head :
      assert (dut.burst_count_reg == 2'd0 || (dut.burst_drop_reg[dut.burst_head_reg] == !slot_live[0] &&
              (!slot_live[0] || dut.burst_idx_reg[dut.burst_head_reg] == slot_index[0])));
      hf_slot_next :
      assert (dut.burst_count_reg != 2'd2 || (dut.burst_drop_reg[!dut.burst_head_reg] == !slot_live[1] &&
              (!slot_live[1] || dut.burst_idx_reg[!dut.burst_head_reg] == slot_index[1])));
      hf_live_order : assert (!live_then_dead && !live_index_bad);
      hf_halt_dead : assert (!halt_ref_reg || live_count == 3'd0);
      hf_issue :
      assert (halt_ref_reg || 16'(issue_ref_reg + 16'(new_request) - cons_ref_reg) == 16'(live_count));
      hf_issue_dut : assert (halt_ref_reg || dut.issue_idx_reg == issue_ref_reg + 16'(new_request));
      hf_issue_prod :
      assert (halt_ref_reg || 16'(issue_ref_reg + 16'(new_request) - cons_ref_reg) <=
              16'(cfg_prod - cons_ref_reg));
      hf_beat_idle : assert (burst_count_reg != 3'd0 || r_beat_reg == 6'd0);
      hf_beat_range : assert (r_beat_reg <= LAST_BEAT);
      hf_queue : assert (burst_count_reg <= 3'd2);

      // ram pointers
      hf_reserved : assert (9'(8'(dut_alloc - dut_wr)) == live_beats);
      hf_partial :
      assert (8'(dut_wr - dut_commit) == ((burst_count_reg != 3'd0 && head_live) ? {2'd0, r_beat_reg} : 8'd0));
      hf_limit : assert (8'(dut_alloc - dut_rd) <= 8'(RAM_DEPTH));
      hf_ptr_order :
      assert (8'(dut_commit - dut_rd) <= 8'(dut_wr - dut_rd) && 8'(dut_wr - dut_rd) <= 8'(dut_alloc - dut_rd));
      hf_index_count :
      assert (9'(8'(dut_commit - dut_rd)) + 9'(dut.rd_beat_reg) == 9'(BEATS) * 9'(dut.idx_count_reg));
      hf_index_ptrs :
      assert (2'(dut.idx_wr_reg - dut.idx_rd_reg) == dut.idx_count_reg[1:0] &&
                              dut.idx_count_reg <= 3'd3);
      hf_rd_beat :
      assert (dut.rd_beat_reg <= LAST_BEAT && (dut.idx_count_reg != 3'd0 || dut.rd_beat_reg == 6'd0));
    end
  end

  // induction helpers: the beats between the ram and the output
  localparam int OW = DW + 17;
  localparam int CHAIN = 5;

  wire [2:0] out_count = dut.u_out.count_reg;
  wire inflight = dut.rd_inflight_reg;
  wire [2:0] chain_len = out_count + 3'(inflight);
  wire [2:0] drop = dut.drop_count_reg;
  wire [5:0] open_tail = (out_beat_reg != 6'd0) ? 6'(BEATS) - out_beat_reg : 6'd0;
  wire [5:0] rd_beat = dut.rd_beat_reg;
  wire [2:0] index_count = dut.idx_count_reg;

  logic chain_index_bad;
  logic chain_last_bad;
  logic chain_data_bad;
  logic [15:0] chain_start_index;
  logic chain_start;

  always @(*) begin
    logic [OW-1:0] entry;
    logic [15:0] entry_index[CHAIN];
    logic entry_last[CHAIN];
    logic [DW-1:0] entry_data[CHAIN];
    logic [6:0] sum;
    logic [5:0] pos;
    logic junk[CHAIN];
    chain_index_bad = 1'b0;
    chain_last_bad = 1'b0;
    chain_data_bad = 1'b0;
    chain_start = 1'b0;
    chain_start_index = 16'd0;
    for (int j = 0; j < CHAIN; j++) begin
      entry = dut.u_out.mem[2'(dut.u_out.rd_ptr_reg+j)];
      if (3'(j) < out_count) begin
        entry_index[j] = entry[DW+1+:16];
        entry_last[j]  = entry[DW];
        entry_data[j]  = entry[DW-1:0];
      end else begin
        entry_index[j] = dut.rd_index_reg;
        entry_last[j]  = dut.rd_last_reg;
        entry_data[j]  = dut.u_ram.rd_data_reg;
      end
      junk[j] = (7'(j) >= 7'(open_tail)) && (7'(j) < 7'(open_tail) + 7'(drop));
      sum = 7'(out_beat_reg) + 7'(j) - ((7'(j) >= 7'(open_tail) + 7'(drop)) ? 7'(drop) : 7'd0);
      pos = (sum >= 7'(BEATS)) ? 6'(sum - 7'(BEATS)) : 6'(sum);
      if (3'(j) < chain_len && !junk[j]) begin
        if (entry_last[j] != (pos == LAST_BEAT)) chain_last_bad = 1'b1;
        if (j == 0 && out_beat_reg != 6'd0 && entry_index[j] != out_index_reg)
          chain_index_bad = 1'b1;
        if (j > 0 && !junk[j-1] && !entry_last[j-1] && entry_index[j] != entry_index[j-1])
          chain_index_bad = 1'b1;
        if (pos == 6'd0) begin
          chain_start = 1'b1;
          chain_start_index = entry_index[j];
        end
        if (track_written_reg && entry_index[j] == pick_index && pos == pick_beat &&
            entry_data[j] != pick_data) begin
          chain_data_bad = 1'b1;
        end
      end
      if (3'(j) == chain_len - 3'd1 && j < 4 && 3'(j) < out_count &&
          (entry_index[j] != dut.rd_index_reg || entry_last[j] != dut.rd_last_reg)) begin
        chain_index_bad = 1'b1;
      end
    end
  end

  // descriptors not yet started at the output, as the unit holds them
  logic [15:0] waiting_index [4];
  logic [ 2:0] waiting_count;

  always @(*) begin
    waiting_count = 3'd0;
    for (int k = 0; k < 4; k++) waiting_index[k] = 16'd0;
    if (chain_start) begin
      waiting_index[0] = chain_start_index;
      waiting_count = 3'd1;
    end
    for (int k = 0; k < 3; k++) begin
      if (3'(k) < index_count && (k > 0 || rd_beat == 6'd0)) begin
        waiting_index[waiting_count[1:0]] = dut.idx_mem_reg[2'(dut.idx_rd_reg+k)];
        waiting_count = waiting_count + 3'd1;
      end
    end
  end

  logic held_bad;

  always @(*) begin
    held_bad = (waiting_count != held_count_reg);
    for (int k = 0; k < 3; k++) begin
      if (3'(k) < held_count_reg && held_index_reg[2'(held_head_reg+k)] != waiting_index[k]) begin
        held_bad = 1'b1;
      end
      if (k > 0 && 3'(k) < held_count_reg && held_flushed_reg[2'(held_head_reg+k)]) held_bad = 1'b1;
    end
  end

  // ages of the held descriptors behind the consumer index: oldest first,
  // strictly falling, the unflushed ones ending at one
  wire  in_progress = (out_beat_reg != 6'd0);
  logic age_bad;

  always @(*) begin
    logic [15:0] age;
    logic [15:0] last_age;
    age_bad  = 1'b0;
    last_age = 16'h4000;
    if (in_progress) begin
      last_age = 16'(cons_ref_reg - out_index_reg);
      if (last_age == 16'd0 || last_age >= 16'h4000) age_bad = 1'b1;
    end
    for (int k = 0; k < 3; k++) begin
      if (3'(k) < held_count_reg) begin
        age = 16'(cons_ref_reg - held_index_reg[2'(held_head_reg+k)]);
        if (age == 16'd0 || age >= last_age) age_bad = 1'b1;
        if (!held_flushed_reg[2'(held_head_reg+k)] && age != 16'(held_count_reg - 3'(k)))
          age_bad = 1'b1;
        last_age = age;
      end
    end
  end

  // where the followed word sits in the ram while it waits there
  logic track_in_ram;
  logic [7:0] track_place;

  always @(*) begin
    track_in_ram = 1'b0;
    track_place  = 8'd0;
    for (int k = 0; k < 3; k++) begin
      if (3'(k) < index_count && dut.idx_mem_reg[2'(dut.idx_rd_reg + k)] == pick_index &&
          (k > 0 || pick_beat >= rd_beat)) begin
        track_in_ram = 1'b1;
        track_place  = 8'(dut_rd - 8'(rd_beat) + 8'(BEATS * k) + 8'(pick_beat));
      end
    end
    if (burst_count_reg != 3'd0 && head_live && head_index == pick_index && pick_beat < r_beat_reg) begin
      track_in_ram = 1'b1;
      track_place  = 8'(dut_commit + 8'(pick_beat));
    end
  end

  wire [7:0] out_fill = 8'(dut.u_out.wr_ptr_reg - dut.u_out.rd_ptr_reg);
  wire [6:0] chain_end = 7'(out_beat_reg) + 7'(chain_len) - 7'(drop);

  always @(posedge clk) begin
    if (check) begin
      hf_out_fifo :
      assert (out_count <= 3'd4 && 2'(out_fill) == out_count[1:0] && chain_len <= 3'd4);
      hf_out_beat : assert (out_beat_reg <= LAST_BEAT && dut.out_beat_reg == out_beat_reg);
      hf_drop :
      assert (drop == 3'd0 || 7'(chain_len) >= 7'(open_tail) + 7'(drop));
      hf_chain_pos : assert (chain_end == 7'(rd_beat) || chain_end == 7'(rd_beat) + 7'(BEATS));
      hf_chain_last : assert (!chain_last_bad);
      hf_chain_index : assert (!chain_index_bad);
      hf_chain_empty :
      assert (chain_len != 3'd0 || out_beat_reg == 6'd0 ||
              (dut.rd_index_reg == out_index_reg && !dut.rd_last_reg));
      hf_ram_current :
      assert (rd_beat == 6'd0 || dut.idx_mem_reg[dut.idx_rd_reg] == dut.rd_index_reg);
      hf_held : assert (!held_bad && held_count_reg <= 3'd3);
      hf_age : assert (!age_bad);
      hf_track_addr : assert (!track_written_reg || track_ptr_reg[6:0] == dut.u_ram.track_addr);
      hf_track_ram :
      assert (!(track_written_reg && track_in_ram) ||
              (track_ptr_reg == track_place && dut.u_ram.track_word == pick_data));
      hf_track_chain : assert (!chain_data_bad);
    end
  end

endmodule
