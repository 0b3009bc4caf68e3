+incdir+rtl
rtl/ipr_fifo.v
dv/checkers/ipr_formal_fifo.sv
dv/formal/fifo/tb_formal_fifo.sv
