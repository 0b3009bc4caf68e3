+incdir+rtl
rtl/ipr_ram_sp.v
dv/checkers/ipr_ram_sp_chk.sv
rtl/ipr_ram_pair.v
dv/checkers/ipr_ram_pair_chk.sv
rtl/ipr_fifo.v
dv/checkers/ipr_ctrl_fifo_chk.sv
rtl/ipr_report_writer.v
rtl/ipr_rw_issue.v
rtl/ipr_rw_queue.v
rtl/ipr_rw_store.v
dv/checkers/ipr_ctrl_writer_chk.sv
dv/unit/report_writer/tb_report_writer.sv
