[tasks]
safety
progress
full
control
reach

[options]
vcd_sim on
safety: mode bmc
safety: depth 20
progress: mode bmc
progress: depth 20
full: mode bmc
full: depth 44
control: mode prove
control: depth 4
reach: mode cover
reach: depth 45

[engines]
safety: smtbmc yices
progress: smtbmc yices
full: smtbmc bitwuzla
control: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
plugin -i slang
safety: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env
progress: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G PROGRESS=1
full: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env
control: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G CONTROL=1
reach: read_slang --single-unit -I. ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G CONTROL=1
prep -top ipr_formal_writer_env
memory_map
opt -fast

[files]
ipr_formal_short_record.vh
../../../rtl/ipr_defs.vh
../../../rtl/ipr_fifo.v
../../../rtl/ipr_report_writer.v
../common/ipr_ram_dp_free.sv
ipr_formal_writer_env.sv
