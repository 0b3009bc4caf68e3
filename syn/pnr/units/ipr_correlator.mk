# the transform data stages and the read pipeline hold no reset, and from any
# state the routed netlist ended without an answer, so it is compared with the
# RTL from the end of a reset held for the 16 clocks of the top's reset check
export EQUIVALENCE_RESET = rst_n: 0
export EQUIVALENCE_RESET_CYCLES = 16

# without the synthesis stages to guide it, the proof from that reset ran out
# of its hour
export EQUIVALENCE_HINTS = stages
