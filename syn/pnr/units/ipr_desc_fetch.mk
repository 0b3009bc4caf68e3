# with the 2 um halo the router left faults at the edge pins of one macro
export MACRO_PLACE_HALO = 5 5
