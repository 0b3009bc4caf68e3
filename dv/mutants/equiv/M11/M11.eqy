[gold]
read_verilog -Igold gold/ipr_report_writer.v gold/ipr_rw_queue.v gold/ipr_rw_store.v gold/ipr_rw_issue.v gold/ipr_fifo.v
read_verilog -lib -Igold gold/ipr_ram_pair.v
prep -top ipr_report_writer
flatten
delete c:u_store.u_buf
expose -input w:u_store.buf_rd_data
expose w:u_store.buf_we_reg w:u_store.buf_wr_addr_reg w:u_store.buf_wr_data_reg w:u_store.buf_flush w:buf_rd_en w:buf_rd_addr

[gate]
read_verilog -Igate gate/ipr_report_writer.v gate/ipr_rw_queue.v gate/ipr_rw_store.v gate/ipr_rw_issue.v gate/ipr_fifo.v
read_verilog -lib -Igate gate/ipr_ram_pair.v
prep -top ipr_report_writer
flatten
delete c:u_store.u_buf
expose -input w:u_store.buf_rd_data
expose w:u_store.buf_we_reg w:u_store.buf_wr_addr_reg w:u_store.buf_wr_data_reg w:u_store.buf_flush w:buf_rd_en w:buf_rd_addr

# The report buffer is cut out of both sides: its read data is a common free
# input and every one of its inputs is an output, so the proof holds for any
# buffer contents and still compares every access to the buffer.

# keep both registers inside the partitions that read them, so that the
# induction carries the relation between them instead of two free cut points
[match ipr_report_writer]
gold-nomatch u_issue.ring_full_reg
gold-nomatch u_queue.prep_valid_reg

# match only the ports, the registers and the FIFO memory: the nets between
# the stages are other names of the same signals, and matching every name
# splits the design into several times as many partitions
gold-nomatch /(?!u_issue\.u_wfifo\.mem$)u_[a-z]+\..*(?<!_reg)/
gold-nomatch /(tok_push|tok_pos|drop_set|drop_pos|ctx_done|launch|slot_return|return_slot|credit_return)/
gold-nomatch /(look_|prep_|buf_rd_data|b_release).*/
gold-nomatch unused_ok

[strategy pdr]
use sby
engine abc pdr
