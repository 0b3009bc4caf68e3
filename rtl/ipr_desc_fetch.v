`include "ipr_defs.vh"

module ipr_desc_fetch (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire [     `IPR_AXI_IDW-1:0] m_axi_arid,
    output wire [      `IPR_AXI_AW-1:0] m_axi_araddr,
    output wire [   `IPR_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [  `IPR_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [ `IPR_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                         m_axi_arlock,
    output wire [ `IPR_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [  `IPR_AXI_PROT_W-1:0] m_axi_arprot,
    output wire [   `IPR_AXI_QOS_W-1:0] m_axi_arqos,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [     `IPR_AXI_IDW-1:0] m_axi_rid,
    input  wire [      `IPR_AXI_DW-1:0] m_axi_rdata,
    input  wire [  `IPR_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    input  wire                         cfg_enable,
    input  wire [      `IPR_AXI_AW-1:0] cfg_base,
    input  wire [ `IPR_RING_LOG2_W-1:0] cfg_size_log2,
    input  wire [`IPR_RING_INDEX_W-1:0] cfg_prod,
    input  wire                         cfg_qreset,
    input  wire                         soft_stop,
    output wire [`IPR_RING_INDEX_W-1:0] st_cons,
    output wire                         st_halt,
    output wire                         ev_desc_err,
    output wire                         axi_idle,
    output wire                         fetch_idle,
    output wire                         desc_valid,
    input  wire                         desc_ready,
    output wire [      `IPR_AXI_DW-1:0] desc_data,
    output wire                         desc_last,
    output wire [`IPR_RING_INDEX_W-1:0] desc_index
);

  localparam DW = `IPR_AXI_DW;
  localparam BEATS = `IPR_DESC_BEATS;
  localparam DEPTH = 128;
  localparam PW = 8;
  localparam [PW-1:0] BURST = BEATS;
  localparam [PW-1:0] ISSUE_LIMIT = DEPTH - BEATS;
  localparam [5:0] LAST_BEAT = BEATS - 1;
  localparam [5:0] DESC_BEATS = BEATS;
  localparam [`IPR_AXI_LEN_W-1:0] ARLEN = BEATS - 1;
  localparam OUT_DEPTH = 4;
  localparam OW = DW + 1 + 16;
  localparam [`IPR_AXI_RESP_W-1:0] RESP_OKAY = 2'b00;

  // ring and queue state
  reg [`IPR_RING_INDEX_W-1:0] issue_idx_reg;
  reg [`IPR_RING_INDEX_W-1:0] cons_reg;
  reg halt_reg;
  reg ev_desc_err_reg;

  // ram pointers with a wrap bit, marking the ends of reserved space, written
  // beats, complete descriptors and read beats
  reg [PW-1:0] alloc_ptr_reg;
  reg [PW-1:0] wr_ptr_reg;
  reg [PW-1:0] commit_ptr_reg;
  reg [PW-1:0] rd_ptr_reg;

  // read request and outstanding bursts, oldest at burst_head_reg
  reg arvalid_reg;
  reg [`IPR_AXI_AW-1:0] araddr_reg;
  reg rready_reg;
  reg [1:0] burst_count_reg;
  reg burst_head_reg;
  reg [1:0] burst_drop_reg;
  reg [`IPR_RING_INDEX_W-1:0] burst_idx_reg[0:1];

  // indices of complete descriptors in the ram
  reg [`IPR_RING_INDEX_W-1:0] idx_mem_reg[0:3];
  reg [1:0] idx_wr_reg;
  reg [1:0] idx_rd_reg;
  reg [2:0] idx_count_reg;

  // ram read side
  reg [5:0] rd_beat_reg;
  reg rd_inflight_reg;
  reg rd_last_reg;
  reg [`IPR_RING_INDEX_W-1:0] rd_index_reg;

  // admission side: beats taken of the open descriptor, and beats at the head
  // of the out fifo that a queue reset has flushed
  reg [5:0] out_beat_reg;
  reg [2:0] drop_count_reg;

  wire [2:0] out_count;
  wire [DW-1:0] ram_rdata;
  wire out_valid;
  wire out_ready;

  // issue decision
  wire [`IPR_RING_INDEX_W-1:0] size_mask = ~(16'hFFFF << cfg_size_log2);
  wire [PW-1:0] reserved = alloc_ptr_reg - rd_ptr_reg;
  wire [29:0] entry_addr = cfg_base[`IPR_AXI_AW-1:10] + {14'd0, issue_idx_reg & size_mask};

  // beat classification
  wire beat = m_axi_rvalid && rready_reg;
  wire beat_drop = burst_drop_reg[burst_head_reg] || cfg_qreset;
  wire beat_err = beat && !beat_drop && (m_axi_rresp != RESP_OKAY);
  wire beat_keep = beat && !beat_drop && (m_axi_rresp == RESP_OKAY);
  wire beat_done = beat_keep && m_axi_rlast;
  wire burst_end = beat && m_axi_rlast;

  // an error beat blocks the request decided in its own cycle, because a
  // request once raised cannot be withdrawn
  wire can_issue = cfg_enable && !halt_reg && !beat_err && !soft_stop && !cfg_qreset && !arvalid_reg &&
      (issue_idx_reg != cfg_prod) && (burst_count_reg != 2'd2) && (reserved <= ISSUE_LIMIT);

  // admission position after this cycle
  wire out_drop = (drop_count_reg != 3'd0) && (out_beat_reg == 6'd0);
  wire out_take = out_valid && out_ready;
  wire desc_take = out_take && !out_drop;
  wire [5:0] out_beat_next = !desc_take ? out_beat_reg : (out_beat_reg == LAST_BEAT) ? 6'd0 : out_beat_reg + 6'd1;
  wire [2:0] chain_count = out_count + {2'd0, rd_inflight_reg} - {2'd0, out_take};
  wire [5:0] chain_end = out_beat_next + {3'd0, chain_count};

  // A queue reset keeps only the descriptor that admission has opened. Its
  // rest stays in the ram while the ram read has not passed its last beat.
  // Every other beat between the ram and admission is dropped at the output.
  wire keep_current = (out_beat_next != 6'd0) && (rd_beat_reg != 6'd0) && (chain_end == rd_beat_reg);
  wire [PW-1:0] keep_end = rd_ptr_reg + (keep_current ? BURST - {2'd0, rd_beat_reg} : {PW{1'b0}});
  wire [5:0] flush_beats = chain_end - ((out_beat_next != 6'd0) ? DESC_BEATS : 6'd0);

  // ram read decision, with room in the out fifo for every read in flight
  wire rd_fire = (commit_ptr_reg != rd_ptr_reg) && ({1'b0, out_count} + {3'd0, rd_inflight_reg} < OUT_DEPTH) &&
      !(cfg_qreset && !keep_current);
  wire rd_end = rd_fire && (rd_beat_reg == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_idx_reg <= 16'd0;
      cons_reg <= 16'd0;
      halt_reg <= 1'b0;
      ev_desc_err_reg <= 1'b0;
      alloc_ptr_reg <= {PW{1'b0}};
      wr_ptr_reg <= {PW{1'b0}};
      commit_ptr_reg <= {PW{1'b0}};
      arvalid_reg <= 1'b0;
      araddr_reg <= {`IPR_AXI_AW{1'b0}};
      rready_reg <= 1'b0;
      burst_count_reg <= 2'd0;
      burst_head_reg <= 1'b0;
      burst_drop_reg <= 2'b00;
      burst_idx_reg[0] <= 16'd0;
      burst_idx_reg[1] <= 16'd0;
      idx_wr_reg <= 2'd0;
      idx_count_reg <= 3'd0;
    end else begin
      rready_reg <= 1'b1;
      ev_desc_err_reg <= beat_err && !halt_reg;

      // address channel
      if (m_axi_arvalid && m_axi_arready) begin
        arvalid_reg <= 1'b0;
      end
      if (can_issue) begin
        arvalid_reg <= 1'b1;
        araddr_reg <= {entry_addr, 10'd0};
        issue_idx_reg <= issue_idx_reg + 16'd1;
        alloc_ptr_reg <= alloc_ptr_reg + BURST;
        burst_idx_reg[burst_head_reg^burst_count_reg[0]] <= issue_idx_reg;
        burst_drop_reg[burst_head_reg^burst_count_reg[0]] <= 1'b0;
      end

      // outstanding bursts
      if (can_issue && !burst_end) begin
        burst_count_reg <= burst_count_reg + 2'd1;
      end else if (burst_end && !can_issue) begin
        burst_count_reg <= burst_count_reg - 2'd1;
      end
      if (burst_end) begin
        burst_head_reg <= !burst_head_reg;
      end

      // beats into the ram
      if (beat_keep) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (beat_done) begin
        commit_ptr_reg <= wr_ptr_reg + 1'b1;
        cons_reg <= cons_reg + 16'd1;
        idx_mem_reg[idx_wr_reg] <= burst_idx_reg[burst_head_reg];
        idx_wr_reg <= idx_wr_reg + 2'd1;
      end
      if (beat_done && !rd_end) begin
        idx_count_reg <= idx_count_reg + 3'd1;
      end else if (rd_end && !beat_done) begin
        idx_count_reg <= idx_count_reg - 3'd1;
      end

      // a read error drops the partial descriptor and every later burst
      if (beat_err) begin
        halt_reg <= 1'b1;
        burst_drop_reg <= 2'b11;
        wr_ptr_reg <= commit_ptr_reg;
        alloc_ptr_reg <= commit_ptr_reg;
        issue_idx_reg <= cons_reg;
      end

      if (cfg_qreset) begin
        halt_reg <= 1'b0;
        cons_reg <= cfg_prod;
        issue_idx_reg <= cfg_prod;
        burst_drop_reg <= 2'b11;
        alloc_ptr_reg <= keep_end;
        wr_ptr_reg <= keep_end;
        commit_ptr_reg <= keep_end;
        idx_wr_reg <= idx_rd_reg + {1'b0, keep_current};
        idx_count_reg <= {2'd0, keep_current && !rd_end};
      end
    end
  end

  // descriptor ram
  ipr_ram_dp #(
      .DEPTH(DEPTH),
      .WIDTH(DW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (beat_keep),
      .wr_addr(wr_ptr_reg[PW-2:0]),
      .wr_data(m_axi_rdata),
      .rd_en  (rd_fire),
      .rd_addr(rd_ptr_reg[PW-2:0]),
      .rd_data(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PW{1'b0}};
      rd_beat_reg <= 6'd0;
      rd_inflight_reg <= 1'b0;
      rd_last_reg <= 1'b0;
      rd_index_reg <= 16'd0;
      idx_rd_reg <= 2'd0;
      out_beat_reg <= 6'd0;
      drop_count_reg <= 3'd0;
    end else begin
      rd_inflight_reg <= rd_fire;
      if (rd_fire) begin
        rd_ptr_reg   <= rd_ptr_reg + 1'b1;
        rd_last_reg  <= rd_end;
        rd_index_reg <= idx_mem_reg[idx_rd_reg];
        rd_beat_reg  <= rd_end ? 6'd0 : rd_beat_reg + 6'd1;
      end
      if (rd_end) begin
        idx_rd_reg <= idx_rd_reg + 2'd1;
      end

      // flushed beats leave the out fifo unseen
      out_beat_reg <= out_beat_next;
      if (cfg_qreset) begin
        drop_count_reg <= keep_current ? 3'd0 : flush_beats[2:0];
      end else if (out_drop && out_valid) begin
        drop_count_reg <= drop_count_reg - 3'd1;
      end
      if (cfg_qreset && !keep_current) begin
        rd_beat_reg <= 6'd0;
      end
    end
  end

  // beats to admission
  wire out_in_ready;
  wire [OW-1:0] out_data;

  ipr_fifo #(
      .WIDTH(OW),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_inflight_reg),
      .in_ready (out_in_ready),
      .in_data  ({rd_index_reg, rd_last_reg, ram_rdata}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_ready = desc_ready || out_drop;
  assign desc_valid = out_valid && !out_drop;
  assign desc_data = out_data[DW-1:0];
  assign desc_last = out_data[DW];
  assign desc_index = out_data[DW+1+:16];

  // read channel constants
  assign m_axi_arid = {`IPR_AXI_IDW{1'b0}};
  assign m_axi_araddr = araddr_reg;
  assign m_axi_arlen = ARLEN;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;
  assign m_axi_arqos = 4'd0;
  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_rready = rready_reg;

  assign st_cons = cons_reg;
  assign st_halt = halt_reg;
  assign ev_desc_err = ev_desc_err_reg;
  assign axi_idle = (burst_count_reg == 2'd0);
  assign fetch_idle = (cons_reg == cfg_prod) && (burst_count_reg == 2'd0) && (commit_ptr_reg == rd_ptr_reg) &&
      !rd_inflight_reg && !out_valid;

  // every burst uses id 0, the out fifo has room by credit, and a flush drops
  // at most the four beats between the ram and admission
  wire unused_ok = &{1'b0, m_axi_rid, cfg_base[9:0], out_in_ready, flush_beats[5:3]};

endmodule
