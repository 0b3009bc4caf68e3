# the regfile macros are most of the area, so the core is packed to keep the
# clock tree short, and input hold against the tree needs many buffers
export CORE_UTILIZATION    = 70
export HOLD_BUFFER_PERCENT = 100
