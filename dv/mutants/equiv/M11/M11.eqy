[gold]
read_verilog -Igold gold/ipr_report_writer.v gold/ipr_rw_queue.v gold/ipr_rw_store.v gold/ipr_rw_issue.v gold/ipr_ram_dp.v gold/ipr_fifo.v
prep -top ipr_report_writer
flatten

[gate]
read_verilog -Igate gate/ipr_report_writer.v gate/ipr_rw_queue.v gate/ipr_rw_store.v gate/ipr_rw_issue.v gate/ipr_ram_dp.v gate/ipr_fifo.v
prep -top ipr_report_writer
flatten

# keep both registers inside the partitions that read them, so that the
# induction carries the relation between them instead of two free cut points
[match ipr_report_writer]
gold-nomatch u_issue.ring_full_reg
gold-nomatch u_queue.prep_valid_reg

[strategy pdr]
use sby
engine abc pdr
