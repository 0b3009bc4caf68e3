`verilator_config

// the slot label is not needed above the timer, which keeps it for its own checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/ipr_top.v" -match "*'tm_slot'*"

// the band extraction's idle flag is covered by the context table's all-free flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/ipr_top.v" -match "*'bx_idle'*"

// each read port takes only its reader's fields of the kept header
lint_off -rule UNUSEDSIGNAL -file "*rtl/ipr_ctx_table.v" -match "*function variable*'kept'*"

