`include "ipr_defs.vh"

module ipr_rw_issue #(
    parameter SW = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire [      `IPR_AXI_AW-1:0] m_axi_awaddr,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [      `IPR_AXI_DW-1:0] m_axi_wdata,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [  `IPR_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    input  wire [      `IPR_AXI_AW-1:0] cfg_base,
    input  wire [ `IPR_RING_LOG2_W-1:0] cfg_size_log2,
    input  wire [`IPR_RING_INDEX_W-1:0] cfg_cons,
    input  wire                         soft_stop,
    input  wire                         prep_valid,
    input  wire [      `IPR_AXI_DW-1:0] prep_hdr0,
    input  wire [      `IPR_AXI_DW-1:0] prep_hdr1,
    input  wire                         prep_use_buf,
    input  wire [               SW-1:0] prep_slot,
    input  wire [      `IPR_NPRE_W-1:0] prep_npre,
    input  wire                         prep_free_slot,
    input  wire                         prep_credit,
    input  wire                         prep_release,
    input  wire [       `IPR_TAG_W-1:0] prep_tag,
    output wire                         launch,
    output wire                         buf_rd_en,
    output wire [ `IPR_RBUF_ADDR_W-1:0] buf_rd_addr,
    input  wire [      `IPR_AXI_DW-1:0] buf_rd_data,
    output wire                         slot_return,
    output wire [               SW-1:0] return_slot,
    output wire                         credit_return,
    output wire                         b_release,
    output wire [       `IPR_TAG_W-1:0] b_release_tag,
    output wire [`IPR_RING_INDEX_W-1:0] st_prod,
    output wire                         st_wait,
    output wire                         ev_record,
    output wire                         ev_write_err,
    output wire                         axi_idle
);

  localparam DW = `IPR_AXI_DW;
  localparam TW = `IPR_TAG_W;
  localparam [5:0] LAST_BEAT = `IPR_REC_BEATS - 1;
  localparam OUT_DEPTH = 4;
  localparam [`IPR_AXI_RESP_W-1:0] RESP_OKAY = 2'b00;

  // record launch: address, ring space and the burst limit
  reg awvalid_reg;
  reg [`IPR_AXI_AW-1:0] awaddr_reg;
  reg [`IPR_RING_INDEX_W-1:0] issue_idx_reg;
  reg [`IPR_RING_INDEX_W-1:0] prod_reg;
  reg [1:0] out_count_reg;
  reg gen_active_reg;
  reg wait_reg;

  wire [`IPR_RING_INDEX_W-1:0] size_mask = ~(16'hFFFF << cfg_size_log2);
  wire [16:0] ring_size = 17'd1 << cfg_size_log2;
  wire [`IPR_RING_INDEX_W-1:0] ring_used = issue_idx_reg - cfg_cons;
  reg ring_full_reg;
  wire [29:0] slot_addr = cfg_base[`IPR_AXI_AW-1:10] + {14'd0, issue_idx_reg & size_mask};

  assign launch = prep_valid && !gen_active_reg && !awvalid_reg && (out_count_reg != 2'd2) && !soft_stop &&
      !ring_full_reg;

  // outstanding records, oldest at burst_head_reg
  reg burst_head_reg;
  reg [1:0] burst_release_reg;
  reg [TW-1:0] burst_tag_reg[0:1];
  reg ev_record_reg;
  reg ev_write_err_reg;
  reg bready_reg;

  wire b_fire = m_axi_bvalid && bready_reg;

  assign b_release = b_fire && burst_release_reg[burst_head_reg];
  assign b_release_tag = burst_tag_reg[burst_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
      awaddr_reg <= {`IPR_AXI_AW{1'b0}};
      issue_idx_reg <= 16'd0;
      prod_reg <= 16'd0;
      out_count_reg <= 2'd0;
      burst_head_reg <= 1'b0;
      burst_release_reg <= 2'b00;
      burst_tag_reg[0] <= {TW{1'b0}};
      burst_tag_reg[1] <= {TW{1'b0}};
      ev_record_reg <= 1'b0;
      ev_write_err_reg <= 1'b0;
      bready_reg <= 1'b0;
      wait_reg <= 1'b0;
      ring_full_reg <= 1'b1;
    end else begin
      bready_reg <= 1'b1;
      wait_reg <= prep_valid && ring_full_reg;

      // the ring check is registered, which is safe because launches are at
      // least a record apart
      ring_full_reg <= ({1'b0, ring_used} >= ring_size);

      if (m_axi_awvalid && m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
      if (launch) begin
        awvalid_reg <= 1'b1;
        awaddr_reg <= {slot_addr, 10'd0};
        issue_idx_reg <= issue_idx_reg + 16'd1;
        burst_release_reg[burst_head_reg^out_count_reg[0]] <= prep_release;
        burst_tag_reg[burst_head_reg^out_count_reg[0]] <= prep_tag;
      end
      if (launch && !b_fire) begin
        out_count_reg <= out_count_reg + 2'd1;
      end else if (b_fire && !launch) begin
        out_count_reg <= out_count_reg - 2'd1;
      end

      // write responses, an error still counting the record as written
      ev_record_reg <= b_fire;
      ev_write_err_reg <= b_fire && (m_axi_bresp != RESP_OKAY);
      if (b_fire) begin
        prod_reg <= prod_reg + 16'd1;
        burst_head_reg <= !burst_head_reg;
      end
    end
  end

  // beat generator
  reg [5:0] gen_beat_reg;
  reg [DW-1:0] gen_hdr0_reg;
  reg [DW-1:0] gen_hdr1_reg;
  reg gen_use_buf_reg;
  reg [SW-1:0] gen_slot_reg;
  reg [`IPR_NPRE_W-1:0] gen_npre_reg;
  reg gen_free_slot_reg;
  reg gen_credit_reg;
  reg beat_valid_reg;
  reg beat_last_reg;
  reg beat_header_reg;
  reg [DW-1:0] beat_hdr_reg;
  reg beat_zero_even_reg;
  reg beat_zero_odd_reg;

  wire [2:0] w_count;
  wire gen_fire = gen_active_reg && ({1'b0, w_count} + {3'd0, beat_valid_reg} < OUT_DEPTH);
  wire gen_end = gen_fire && (gen_beat_reg == LAST_BEAT);
  wire [4:0] gen_word = gen_beat_reg[4:0] - 5'd2;
  wire [6:0] gen_even = {1'b0, gen_word, 1'b0};
  wire [6:0] gen_odd = {1'b0, gen_word, 1'b1};

  // The buffer answers two clocks after a read and holds its data until the
  // next read returns, so each read is issued one beat ahead and its data is
  // there in the clock after its own beat is generated.
  wire [4:0] next_word = gen_beat_reg[4:0] - 5'd1;

  assign buf_rd_en = gen_fire && (gen_beat_reg >= 6'd1) && (gen_beat_reg < LAST_BEAT) && gen_use_buf_reg;
  assign buf_rd_addr = {gen_slot_reg, next_word};

  // slot returns once the record has left the buffer
  assign slot_return = gen_end && gen_free_slot_reg;
  assign return_slot = gen_slot_reg;
  assign credit_return = gen_end && gen_credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_active_reg <= 1'b0;
      gen_beat_reg   <= 6'd0;
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= gen_fire;
      if (launch) begin
        gen_active_reg <= 1'b1;
        gen_beat_reg   <= 6'd0;
      end else if (gen_fire) begin
        gen_beat_reg <= gen_beat_reg + 6'd1;
        if (gen_end) begin
          gen_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      gen_hdr0_reg <= prep_hdr0;
      gen_hdr1_reg <= prep_hdr1;
      gen_use_buf_reg <= prep_use_buf;
      gen_slot_reg <= prep_slot;
      gen_npre_reg <= prep_npre;
      gen_free_slot_reg <= prep_free_slot;
      gen_credit_reg <= prep_credit;
    end
    if (gen_fire) begin
      beat_last_reg <= (gen_beat_reg == LAST_BEAT);
      beat_header_reg <= (gen_beat_reg < 6'd2);
      beat_hdr_reg <= gen_beat_reg[0] ? gen_hdr1_reg : gen_hdr0_reg;
      beat_zero_even_reg <= !gen_use_buf_reg || (gen_even >= gen_npre_reg);
      beat_zero_odd_reg <= !gen_use_buf_reg || (gen_odd >= gen_npre_reg);
    end
  end

  wire [DW-1:0] beat_data = beat_header_reg ? beat_hdr_reg :
      {beat_zero_odd_reg ? 64'd0 : buf_rd_data[127:64], beat_zero_even_reg ? 64'd0 : buf_rd_data[63:0]};

  // write beats
  wire w_valid;
  wire w_in_ready;
  wire [DW:0] w_data;

  ipr_fifo #(
      .WIDTH(DW + 1),
      .DEPTH(OUT_DEPTH)
  ) u_wfifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid_reg),
      .in_ready (w_in_ready),
      .in_data  ({beat_last_reg, beat_data}),
      .out_valid(w_valid),
      .out_ready(m_axi_wready),
      .out_data (w_data),
      .count    (w_count)
  );

  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_wdata = w_data[DW-1:0];
  assign m_axi_wlast = w_data[DW];
  assign m_axi_wvalid = w_valid;
  assign m_axi_bready = bready_reg;

  assign st_prod = prod_reg;
  assign st_wait = wait_reg;
  assign ev_record = ev_record_reg;
  assign ev_write_err = ev_write_err_reg;
  assign axi_idle = (out_count_reg == 2'd0);

  // the w fifo has room by credit
  wire unused_ok = &{1'b0, cfg_base[9:0], w_in_ready};

endmodule
