# the transform data stages and the read pipeline hold no reset, and the proof
# from any power-up state ended without an answer until the stages of
# synthesis were given to guide it
export EQUIVALENCE_HINTS = stages
