[tasks]
full
reach
order
release
full_order
full_release
progress
control

[options]
vcd_sim on
order: mode prove
order: depth 2
release: mode prove
release: depth 2
full_order: mode prove
full_order: depth 2
full_release: mode prove
full_release: depth 2
full: mode bmc
full: depth 44
progress: mode bmc
progress: depth 20
control: mode prove
control: depth 4
reach: mode cover
reach: depth 45

[engines]
order: smtbmc bitwuzla
release: smtbmc bitwuzla
full_order: smtbmc bitwuzla
full_release: smtbmc bitwuzla
full: smtbmc bitwuzla
progress: smtbmc yices
control: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
plugin -i slang
order: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G ORDER=1 -G TOK_LOG2=2
release: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G RELEASE=1 -G TOK_LOG2=2
full_order: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G ORDER=1 -G TOK_LOG2=2
full_release: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G RELEASE=1 -G TOK_LOG2=2
full: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env
progress: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G PROGRESS=1
control: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G CONTROL=1
reach: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_rw_queue.v ipr_rw_store.v ipr_rw_issue.v ipr_ram_pair_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G CONTROL=1
prep -top ipr_formal_writer_env
memory_map
opt -fast

[files]
ipr_formal_short_record.vh
../../../rtl/ipr_defs.vh
../../../rtl/ipr_fifo.v
../../../rtl/ipr_report_writer.v
../../../rtl/ipr_rw_queue.v
../../../rtl/ipr_rw_store.v
../../../rtl/ipr_rw_issue.v
../common/ipr_ram_pair_free.sv
ipr_formal_writer_env.sv
