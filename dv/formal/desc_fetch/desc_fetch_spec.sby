[tasks]
halt
flush

[options]
vcd_sim on
mode bmc
halt: depth 20
flush: depth 60

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
halt: read_slang -I. ipr_fifo.v ipr_desc_fetch.v ipr_ram_dp_track.sv ipr_formal_fetch_env.sv --top ipr_formal_fetch_env -G SPEC=1
flush: read_slang -I. ipr_fifo.v ipr_desc_fetch.v ipr_ram_dp_track.sv ipr_formal_fetch_env.sv --top ipr_formal_fetch_env -G SPEC=2
setundef -undriven -anyconst w:dut.u_ram.track_addr
prep -top ipr_formal_fetch_env
memory_map
opt -fast

[files]
../../../rtl/ipr_defs.vh
../../../rtl/ipr_fifo.v
../../../rtl/ipr_desc_fetch.v
ipr_ram_dp_track.sv
ipr_formal_fetch_env.sv
