# banks placed by hand, with their pins facing the channels of their registers
export CORE_UTILIZATION =
export DIE_AREA = 0 0 524 724
export CORE_AREA = 2 2 522 722
export MACRO_PLACEMENT_TCL = $(PNR_HOME)units/ipr_spec_store_macros.tcl
