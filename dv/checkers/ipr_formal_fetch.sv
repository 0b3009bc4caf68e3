module ipr_formal_fetch_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         cfg_enable,
    input logic [ 39:0] cfg_base,
    input logic [  3:0] cfg_size_log2,
    input logic [ 15:0] cfg_prod,
    input logic         cfg_qreset,
    input logic         soft_stop,
    input logic [ 15:0] st_cons,
    input logic         st_halt,
    input logic         ev_desc_err,
    input logic         desc_valid,
    input logic         desc_ready,
    input logic [127:0] desc_data,
    input logic         desc_last,
    input logic [ 15:0] desc_index,
    input logic [  7:0] alloc_ptr_reg,
    input logic [  7:0] wr_ptr_reg,
    input logic [  7:0] rd_ptr_reg,
    input logic [  5:0] rd_beat_reg,
    input logic [ 15:0] rd_index_reg
);

  localparam int BEATS = 44;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef struct {
    logic [15:0]  index;
    logic         live;
    logic [127:0] data[BEATS];
  } burst_t;

  typedef struct {
    logic [15:0]  index;
    logic         flushed;
    logic [127:0] data[BEATS];
  } desc_t;

  // request and read slave state
  logic ar_pending_reg;
  logic [15:0] ar_index_reg;
  logic ar_live_reg;
  logic [15:0] issue_ref_reg;
  logic enable_prev;
  logic soft_stop_prev;
  burst_t bursts[$];
  int r_beat;

  // reference of the consumer index, halt and error
  logic [15:0] cons_ref_reg;
  logic halt_ref_reg;
  logic error_prev;

  // received descriptors not yet started at the output, and the one in progress
  desc_t held[$];
  desc_t current;
  logic [15:0] current_index;
  int out_beat;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire pop = desc_valid && desc_ready;
  wire start = pop && (out_beat == 0);
  wire new_request = m_axi_arvalid && !ar_pending_reg;
  wire [15:0] request_index = new_request ? issue_ref_reg : ar_index_reg;
  wire request_live = new_request ? !halt_ref_reg : ar_live_reg;
  wire [16:0] ring_size = 17'd1 << cfg_size_log2;
  wire [15:0] ring_mask = 16'(ring_size - 17'd1);

  logic head_live;
  logic [15:0] head_index;
  logic beat_live;
  logic beat_error;
  logic beat_keep;
  logic desc_done;
  logic kill;
  int take_pos;
  logic take_found;
  logic [127:0] expected_data;
  int live_beats;
  int outstanding;

  // the inputs of a cycle are stable at the falling edge, where the values
  // that depend on the reference queues are worked out
  always @(negedge clk) begin
    head_live = (bursts.size() != 0) && bursts[0].live;
    head_index = (bursts.size() != 0) ? bursts[0].index : 16'd0;
    beat_live = r_take && head_live && !cfg_qreset;
    beat_error = beat_live && (m_axi_rresp != 2'b00);
    beat_keep = beat_live && (m_axi_rresp == 2'b00);
    desc_done = beat_keep && m_axi_rlast;
    kill = cfg_qreset || beat_error;

    // the first held entry that matches, every entry ahead of it flushed
    take_pos = 0;
    take_found = 1'b0;
    for (int k = 0; k < held.size(); k++) begin
      if (!take_found && held[k].index == desc_index) begin
        take_found = 1'b1;
        take_pos   = k;
      end
      if (!take_found && !held[k].flushed) break;
    end

    if (start) expected_data = take_found ? held[take_pos].data[0] : '0;
    else expected_data = current.data[out_beat];

    live_beats = head_live ? BEATS - r_beat : 0;
    for (int k = 1; k < bursts.size(); k++) if (bursts[k].live) live_beats += BEATS;
    if (m_axi_arvalid && request_live) live_beats += BEATS;
    outstanding = bursts.size() + int'(m_axi_arvalid);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_pending_reg <= 1'b0;
      ar_live_reg <= 1'b0;
      issue_ref_reg <= 16'd0;
      enable_prev <= 1'b0;
      soft_stop_prev <= 1'b1;
      bursts.delete();
      r_beat = 0;
      cons_ref_reg <= 16'd0;
      halt_ref_reg <= 1'b0;
      error_prev   <= 1'b0;
      held.delete();
      out_beat = 0;
    end else begin
      enable_prev <= cfg_enable;
      soft_stop_prev <= soft_stop;
      error_prev <= beat_error;

      // requests
      ar_pending_reg <= m_axi_arvalid && !m_axi_arready;
      ar_index_reg <= request_index;
      ar_live_reg <= request_live && !kill;
      if (new_request) issue_ref_reg <= issue_ref_reg + 16'd1;

      // read data of the oldest burst
      if (r_take && bursts.size() != 0) begin
        if (beat_keep) bursts[0].data[r_beat] = m_axi_rdata;
        r_beat = m_axi_rlast ? 0 : r_beat + 1;
      end
      if (desc_done) begin
        desc_t d;
        d.index = bursts[0].index;
        d.flushed = 1'b0;
        d.data = bursts[0].data;
        held.push_back(d);
      end
      if (r_take && m_axi_rlast && bursts.size() != 0) void'(bursts.pop_front());
      if (kill) foreach (bursts[k]) bursts[k].live = 1'b0;
      if (ar_take) begin
        burst_t b;
        b.index = request_index;
        b.live  = request_live && !kill;
        bursts.push_back(b);
      end

      // reference indices and halt
      if (desc_done) cons_ref_reg <= cons_ref_reg + 16'd1;
      if (beat_error) halt_ref_reg <= 1'b1;
      if (cfg_qreset) begin
        cons_ref_reg  <= cfg_prod;
        issue_ref_reg <= cfg_prod;
        halt_ref_reg  <= 1'b0;
      end

      // output
      if (start && take_found) begin
        current = held[take_pos];
        current_index <= held[take_pos].index;
        for (int k = 0; k <= take_pos; k++) void'(held.pop_front());
      end
      if (pop) out_beat = desc_last ? 0 : out_beat + 1;

      // a queue reset flushes every descriptor not yet started
      if (cfg_qreset) held.delete();
    end
  end

  // read requests
  f_df_ar_format :
  assert property (m_axi_arvalid |-> m_axi_arlen == 8'd43 && m_axi_arsize == 3'd4 &&
                   m_axi_arburst == 2'b01 && m_axi_araddr[9:0] == 10'd0);
  f_df_ar_4k :
  assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + 13'd704 <= 13'h1000);
  f_df_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ));
  f_df_ar_addr :
  assert property (new_request |->
                   m_axi_araddr == cfg_base + {14'd0, issue_ref_reg & ring_mask, 10'd0});
  f_df_ar_due :
  assert property (new_request |-> enable_prev && !soft_stop_prev &&
                   16'(issue_ref_reg - cons_ref_reg) < 16'(cfg_prod - cons_ref_reg));
  f_df_two_bursts :
  assert property (outstanding <= 2);
  f_df_room :
  assert property (live_beats + int'(8'(wr_ptr_reg - rd_ptr_reg)) <= 128);

  // consumer index, halt and error
  f_df_cons :
  assert property (st_cons == cons_ref_reg);
  f_df_cons_prod :
  assert property (desc_done |-> 16'(cfg_prod - head_index) != 16'd0 &&
                   17'(16'(cfg_prod - head_index)) <= ring_size);
  f_df_halt :
  assert property (st_halt == halt_ref_reg);
  f_df_error_event :
  assert property (ev_desc_err == error_prev);
  f_df_error_cons :
  assert property (beat_error |-> st_cons == head_index);

  // descriptors at the output
  f_df_out_hold :
  assert property (desc_valid && !desc_ready && !cfg_qreset |=> desc_valid && $stable(
      desc_data
  ) && $stable(
      desc_last
  ) && $stable(
      desc_index
  ));
  f_df_out_order :
  assert property (start |-> take_found);
  f_df_out_whole :
  assert property (pop |-> desc_last == (out_beat == BEATS - 1) &&
                   (out_beat == 0 || desc_index == current_index));
  f_df_out_data :
  assert property (pop && (!start || take_found) |-> desc_data == expected_data);

endmodule

bind ipr_desc_fetch ipr_formal_fetch_chk u_formal_fetch_chk (.*);
