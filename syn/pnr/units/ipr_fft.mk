# the proof from any power-up state took 72 minutes without hints on the
# release layout, and ran out of the default hour once, so it keeps two hours
export EQUIVALENCE_WALL = 7200
# the same transform core as the correlator, whose proof answered only with
# the stages of synthesis to guide it; with them this unit's proof took
# about 5 minutes
export EQUIVALENCE_HINTS = stages
