[gold]
read_verilog -Igold gold/ipr_sc_extract.v m16_env.v
prep -top m16_env
flatten

[gate]
read_verilog -Igate gate/ipr_sc_extract.v m16_env.v
prep -top m16_env
flatten

# the half register, the registers that carry its value towards the outputs,
# the valid and start stages that decide when it is read, and the environment
# registers stay inside the partitions that read them
[match m16_env]
gold-nomatch dut.job_half_reg
gold-nomatch dut.s1_valid_reg
gold-nomatch dut.s1_first_reg
gold-nomatch dut.s1_stream_reg
gold-nomatch dut.s2_valid_reg
gold-nomatch dut.s3_valid_reg
gold-nomatch dut.s2_half_reg
gold-nomatch dut.s2_occ_half_reg
gold-nomatch dut.s3_half_reg
gold-nomatch dut.s3_lane_half_reg
gold-nomatch dut.beat_half
gold-nomatch dut.occ_half
gold-nomatch dut.lane_half
gold-nomatch dut.wr_half_next
gold-nomatch dut.occ_start
gold-nomatch dut.st_wr_half
gold-nomatch dut.sx_half
gold-nomatch dut.fout_valid
gold-nomatch dut.fout_first
gold-nomatch dut.fout_stream
gold-nomatch dut.first_stream
gold-nomatch dut.smask
gold-nomatch dut.sc_rd_hdr
gold-nomatch seen_reg
gold-nomatch lead_reg
gold-nomatch lead
gold-nomatch lead_mask
gold-nomatch upper
gold-nomatch lead_stream_reg
gold-nomatch hdr_reg

# wide input and loop wires are left to the partitions that read them, so
# that they do not give a partition for every bit
gold-nomatch hdr
gold-nomatch dut.occ_bins
gold-nomatch dut.fout_data
gold-nomatch dut.fout_bin
gold-nomatch dut.diff
gold-nomatch dut.q
gold-nomatch dut.i
gold-nomatch dut.f
gold-nomatch dut.b
gold-nomatch dut.d
gold-nomatch dut.word_i
gold-nomatch dut.word_q

[strategy pdr]
use sby
engine abc pdr
