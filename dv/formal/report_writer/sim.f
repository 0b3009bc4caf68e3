+incdir+rtl
rtl/ipr_ram_dp.v
rtl/ipr_fifo.v
dv/checkers/ipr_ctrl_fifo_chk.sv
rtl/ipr_report_writer.v
dv/checkers/ipr_ctrl_writer_chk.sv
dv/checkers/ipr_formal_writer.sv
dv/unit/report_writer/tb_report_writer.sv
