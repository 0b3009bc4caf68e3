# the placer sets the eight buffer macros side by side, and channels of 2 um
# in front of their pins do not route
export MACRO_PLACE_HALO = 5 5
