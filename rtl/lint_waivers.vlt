`verilator_config

// the slot label is not needed above the timer, which keeps it for its own checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/ipr_top.v" -match "*'tm_slot'*"

// every read port returns the arm-time copy, and only the detector reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/ipr_top.v" -match "*'ctx_rd_ax'*"

// the band extraction's idle flag is covered by the context table's all-free flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/ipr_top.v" -match "*'bx_idle'*"
