# the proof from any power-up state took 72 minutes on two threads of a busy
# machine and ran out of the default hour once, so it is given two hours
export EQUIVALENCE_WALL = 7200
