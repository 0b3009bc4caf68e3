# repair hold to 15 ps, because the wires of the routed layout left the write
# data pins of the window list macros up to 7 ps short at BC with no margin
export HOLD_SLACK_MARGIN = 15
