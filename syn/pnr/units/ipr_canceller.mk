# the product and estimate stages hold no reset, and the proof from any
# power-up state ran 35 minutes without an answer until the stages of
# synthesis were given to guide it
export EQUIVALENCE_HINTS = stages
