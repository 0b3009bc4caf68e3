source $::env(TOP_SDC_FILE)

# The register across a port sits on a clock tree of its own, which the
# layout of a unit takes to be like the unit's own tree. The minimum port
# delays therefore count from the clock's arrival at one register of the unit
# rather than from the ideal edge, at each corner. Counted from the ideal
# edge, hold repair delays every input path by the whole tree. Synthesis
# times no hold and keeps the ideal edge.
set far_register [lindex [all_registers -clock_pins] 0]
unset_input_delay -min -clock clk $in_ports
unset_output_delay -min -clock clk $out_ports
foreach direction {input output} all_ports [list $in_ports $out_ports] {
  set rows [expr {[dict exists $port_min_delays $direction] ? [dict get $port_min_delays $direction] : {}}]
  foreach port $all_ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    if {[dict exists $rows $name]} {
      set minimum [dict get $rows $name]
    } elseif {[dict exists $rows *]} {
      set minimum [dict get $rows *]
    } else {
      continue
    }
    set_${direction}_delay -clock clk -min $minimum -add_delay -reference_pin $far_register $port
  }
}

# The clock is propagated after the clock tree, so the skew that the 50 ps
# of synthesis covered is computed in layout. Hold keeps 20 ps for the gap
# between the route estimate and extraction, and for on-chip variation.
set_clock_uncertainty -hold 20 [get_clocks clk]
