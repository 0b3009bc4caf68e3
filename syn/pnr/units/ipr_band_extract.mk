# the filter rows and delay lines hold no reset, so the routed netlist is
# compared with the RTL from the end of a reset rather than from any state
export EQUIVALENCE_RESET = rst_n: 0
