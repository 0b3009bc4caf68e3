[tasks]
fixed
free
reach

[options]
vcd_sim on
fixed: mode prove
fixed: depth 3
free: mode prove
free: depth 3
reach: mode cover
reach: depth 70

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
fixed: read_slang -I. ipr_fifo.v ipr_desc_fetch.v ipr_ram_dp_track.sv ipr_formal_fetch_env.sv --top ipr_formal_fetch_env
free: read_slang -I. ipr_fifo.v ipr_desc_fetch.v ipr_ram_dp_track.sv ipr_formal_fetch_env.sv --top ipr_formal_fetch_env -G FREE_CFG=1
reach: read_slang -I. ipr_fifo.v ipr_desc_fetch.v ipr_ram_dp_track.sv ipr_formal_fetch_env.sv --top ipr_formal_fetch_env -G SPEC=3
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
