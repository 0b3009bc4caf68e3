# the filter rows and data stages hold no reset, so the routed netlist is
# compared with the RTL from the end of a reset rather than from any state,
# with the reset held for the 16 clocks of the top's reset check
export EQUIVALENCE_RESET = rst_n: 0
export EQUIVALENCE_RESET_CYCLES = 16
