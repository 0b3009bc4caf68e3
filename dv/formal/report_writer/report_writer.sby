[tasks]
safety
progress

[options]
safety: mode bmc
safety: depth 20
progress: mode bmc
progress: depth 20

[engines]
smtbmc yices

[script]
plugin -i slang
safety: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env
progress: read_slang --single-unit -I. ipr_formal_short_record.vh ipr_fifo.v ipr_report_writer.v ipr_ram_dp_free.sv ipr_formal_writer_env.sv --top ipr_formal_writer_env -G PROGRESS=1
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
