module ipr_formal_ctx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        free_valid,
    input logic [ 3:0] free_tag,
    input logic        all_free,
    input logic        wr,
    input logic [ 3:0] wr_tag,
    input logic        rel_valid,
    input logic [ 3:0] rel_tag,
    input logic        arm_fire,
    input logic [ 3:0] arm_tag,
    input logic        bad_set,
    input logic [ 3:0] bad_tag,
    input logic        cancel_valid,
    input logic [ 3:0] cancel_tag,
    input logic [ 3:0] cancel_reason,
    input logic        done_set,
    input logic [ 3:0] done_tag,
    input logic [15:0] busy_reg,
    input logic [15:0] st_done,
    input logic [15:0] st_bad,
    input logic [63:0] st_reason,
    input logic [375:0] wr_hdr,
    input logic [3:0] band_rd_tag,
    input logic [81:0] band_rd_hdr,
    input logic [3:0] window_rd_tag,
    input logic [15:0] window_rd_hdr,
    input logic [3:0] extract_rd_tag,
    input logic [117:0] extract_rd_hdr,
    input logic [3:0] corr_rd_tag,
    input logic [133:0] corr_rd_hdr,
    input logic [3:0] det_rd_tag,
    input logic [24:0] det_rd_hdr,
    input logic [3:0] cx_rd_tag,
    input logic [128:0] cx_rd_hdr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // owners and marks as the requests describe them
  logic [15:0] owned_reg;
  logic [15:0] done_reg;
  logic [15:0] bad_reg;
  logic [15:0] armed_reg;
  logic [63:0] reason_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg  <= '0;
      done_reg   <= '0;
      bad_reg    <= '0;
      armed_reg  <= '0;
      reason_reg <= '0;
    end else begin
      if (done_set) done_reg[done_tag] <= 1'b1;
      // a stream mark counts only on an armed context
      if (arm_fire) armed_reg[arm_tag] <= 1'b1;
      if (bad_set && !bad_reg[bad_tag] && (armed_reg[bad_tag] || (arm_fire && arm_tag == bad_tag))) begin
        bad_reg[bad_tag] <= 1'b1;
        reason_reg[4*bad_tag+:4] <= 4'd7;
      end
      if (cancel_valid) begin
        done_reg[cancel_tag] <= 1'b1;
        if (!bad_reg[cancel_tag]) begin
          bad_reg[cancel_tag] <= 1'b1;
          reason_reg[4*cancel_tag+:4] <= cancel_reason;
        end
      end
      if (rel_valid) begin
        armed_reg[rel_tag] <= 1'b0;
        owned_reg[rel_tag] <= 1'b0;
        done_reg[rel_tag] <= 1'b0;
        bad_reg[rel_tag] <= 1'b0;
        reason_reg[4*rel_tag+:4] <= 4'd0;
      end
      if (wr) begin
        armed_reg[wr_tag] <= 1'b0;
        owned_reg[wr_tag] <= 1'b1;
        done_reg[wr_tag] <= 1'b0;
        bad_reg[wr_tag] <= 1'b0;
        reason_reg[4*wr_tag+:4] <= 4'd0;
      end
    end
  end

  wire [15:0] below_offer = (16'd1 << free_tag) - 16'd1;

  f_ctx_offer_free :
  assert property (!free_valid || !owned_reg[free_tag]);
  f_ctx_offer_lowest :
  assert property (free_valid == !(&owned_reg) && (~owned_reg & below_offer) == '0);
  f_ctx_busy_exact :
  assert property (busy_reg == owned_reg);
  f_ctx_all_free :
  assert property (all_free == (owned_reg == '0));
  f_ctx_marks_owned :
  assert property (((st_done | st_bad) & ~owned_reg) == '0);
  f_ctx_done_exact :
  assert property (st_done == done_reg);
  f_ctx_bad_exact :
  assert property (st_bad == bad_reg);
  f_ctx_reason_exact :
  assert property (st_reason == reason_reg);

  // header reads: the fields of the last allocation of the tag, an
  // allocation in the read cycle included; the registers keep their contents
  // through a reset, and so does this reference
  logic [375:0] hdr_m[16];
  logic [15:0] known_m = '0;
  logic [375:0] seen[6];
  logic seen_ok[6] = '{6{1'b0}};
  wire [3:0] rd_tags[6] = '{band_rd_tag, window_rd_tag, extract_rd_tag, corr_rd_tag, det_rd_tag, cx_rd_tag};

  function automatic logic [81:0] band_of(input logic [375:0] h);
    band_of = {h[19:12], h[11:8], h[39:36], h[35:34], h[130:99], h[162:131]};
  endfunction
  function automatic logic [15:0] window_of(input logic [375:0] h);
    window_of = {h[19:12], h[11:8], h[39:36]};
  endfunction
  function automatic logic [117:0] extract_of(input logic [375:0] h);
    extract_of = {h[375], h[374], h[19:12], h[3:2], h[7:6], h[350:247]};
  endfunction
  function automatic logic [133:0] corr_of(input logic [375:0] h);
    corr_of = {h[373:371], h[19:12], h[26:20], h[3:2], h[43:40], h[39:36], h[7:6], h[350:247]};
  endfunction
  function automatic logic [24:0] det_of(input logic [375:0] h);
    det_of = {h[373:371], h[26:20], h[33:27], h[3:2], h[39:36], h[35:34]};
  endfunction
  function automatic logic [128:0] cx_of(input logic [375:0] h);
    cx_of = {h[39:36], h[375], h[374], h[373:371], h[19:12], h[43:40], h[3:2], h[7:6], h[350:247]};
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 6; p++) begin
      seen[p] <= (wr === 1'b1 && wr_tag == rd_tags[p]) ? wr_hdr : hdr_m[rd_tags[p]];
      seen_ok[p] <= known_m[rd_tags[p]] || (wr === 1'b1 && wr_tag == rd_tags[p]);
    end
    if (wr === 1'b1) begin
      hdr_m[wr_tag] <= wr_hdr;
      known_m[wr_tag] <= 1'b1;
    end
  end

  logic kept_ok;

  always @(*) begin
    logic [375:0] h;
    kept_ok = 1'b1;
    for (int t = 0; t < 16; t++) begin
      h = hdr_m[t];
      if (known_m[t] && ipr_ctx_table.kept_reg[t] !== {h[375:371], h[350:247], h[162:131], h[130:99], h[43:40], h[39:36],
                                                       h[35:34], h[33:27], h[26:20], h[19:12], h[11:8], h[7:6],
                                                       h[3:2]}) begin
        kept_ok = 1'b0;
      end
    end
  end

  f_hc_kept :
  assert property (kept_ok);
  f_ctx_header_read :
  assert property ((!seen_ok[0] || band_rd_hdr == band_of(seen[0])) &&
                   (!seen_ok[1] || window_rd_hdr == window_of(seen[1])) &&
                   (!seen_ok[2] || extract_rd_hdr == extract_of(seen[2])) &&
                   (!seen_ok[3] || corr_rd_hdr == corr_of(seen[3])) &&
                   (!seen_ok[4] || det_rd_hdr == det_of(seen[4])) &&
                   (!seen_ok[5] || cx_rd_hdr == cx_of(seen[5])));

endmodule

bind ipr_ctx_table ipr_formal_ctx_chk u_formal_ctx_chk (.*);
