module ipr_corr_extract_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s3_valid_reg,
    input logic [3:0] s3_kept_reg,
    input logic [7:0] s3_sub_bank_reg,
    input logic       s1_valid_reg,
    input logic       s1_first_reg,
    input logic [2:0] s1_stream_reg,
    input logic [2:0] first_stream,
    input logic       beat_half,
    input logic       beat_double,
    input logic       rel_valid,
    input logic       rel_half,
    input logic       rel_double
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the kept lanes of one beat go to four different sub-banks
  for (genvar p = 0; p < 4; p++) begin : g_lane
    for (genvar q = p + 1; q < 4; q++) begin : g_other
      a_lane_banks :
      assert property (s3_valid_reg && s3_kept_reg[p] && s3_kept_reg[q]
                       |-> s3_sub_bank_reg[2*p+:2] != s3_sub_bank_reg[2*q+:2])
      else $error("lanes %0d and %0d of one beat map to sub-bank %0d", p, q,
                  s3_sub_bank_reg[2*p+:2]);
    end
  end

  // a new occasion only takes a half that the correlator has released
  logic [1:0] busy;
  wire        occ_start = s1_valid_reg && s1_first_reg && (s1_stream_reg == first_stream);
  wire  [1:0] claim = !occ_start ? 2'b00 : (beat_double ? 2'b11 : (2'b01 << beat_half));
  wire  [1:0] release_mask = !rel_valid ? 2'b00 : (rel_double ? 2'b11 : (2'b01 << rel_half));

  always @(posedge clk) begin
    if (!rst_n) busy <= 2'b00;
    else busy <= (busy & ~release_mask) | claim;
  end

  a_overrun :
  assert property ((claim & busy & ~release_mask) == 2'b00)
  else $error("spectrum store half still in use when a new occasion arrives");

endmodule

bind ipr_sc_extract ipr_corr_extract_chk u_corr_extract_chk (.*);
