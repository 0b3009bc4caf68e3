# The flow's repair after the clock tree stops at a fifth of the cells in hold
# buffers. Units with many short paths between registers need more against
# the 50 ps clock uncertainty, so hold is repaired once more here, up to
# HOLD_BUFFER_PERCENT of the cells.
repair_timing_helper -hold -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
