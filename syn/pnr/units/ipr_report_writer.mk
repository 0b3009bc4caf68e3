# set for the eight register-file macros that the placer put side by side,
# whose 2 um channels did not route; the two 256x128 macros route with it
export MACRO_PLACE_HALO = 5 5
