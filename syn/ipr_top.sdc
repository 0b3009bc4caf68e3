# 491.52 MHz, ASAP7 units are picoseconds
set clk_period 2035
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Insertion delay of each unit's clock tree at the fast corner, the earliest
# register, measured after clock tree synthesis. The register on the far side
# of a port sits on a tree of its own, so the minimum port delays count from a
# clock of this latency rather than the ideal edge. Without it, hold repair
# delays every input path by the whole tree. The fast corner is the smaller,
# so this is pessimistic for the inputs at the slow corner. Synthesis names
# no unit and times no hold, so it keeps its own estimate of the tree.
set tree_latency {
  ipr_admission       81
  ipr_combiner        77
  ipr_corr_cmul       58
  ipr_csr             46
  ipr_desc_fetch      77
  ipr_det_lane        37
  ipr_div_iter        32
  ipr_div_pipe        34
  ipr_fifo            15
  ipr_root_gen        53
  ipr_sc_extract      54
  ipr_slot_timer      44
}
set far_latency 0
if {[info exists ::env(DESIGN_NAME)] && [dict exists $tree_latency $::env(DESIGN_NAME)]} {
  set far_latency [dict get $tree_latency $::env(DESIGN_NAME)]
}
create_clock -name clk_far -period $clk_period
set_clock_uncertainty 50 [get_clocks clk_far]
if {$far_latency > 0} {
  set_clock_latency -source $far_latency [get_clocks clk_far]
}

# ports other than the clock see a register on the far side; the maximum
# delays keep the 600 ps budget from the ideal edge
set in_ports [all_inputs -no_clocks]
set_input_delay  -clock clk -max 600 $in_ports
set_input_delay  -clock clk_far -min 50 -add_delay $in_ports
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk_far -min 50 -add_delay [all_outputs]
